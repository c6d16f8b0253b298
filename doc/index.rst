Bressay-FTL
===========

.. toctree::
   :maxdepth: 1

   interface
   registers
   formats
   microarchitecture
   design_review
   model_checking
   formal
   verification
   synthesis
