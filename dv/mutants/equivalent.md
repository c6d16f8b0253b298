# Equivalent mutants

These rows change nothing that can be seen at the ports of their unit, so no
test can kill them. Each has a proof under `eqv/<id>/`, run by `make
mutants-eqv` (`bash dv/mutants/eqv/run.sh <id>` for one row). The script
writes the mutated copy of the row's file with its module renamed, so the
proof always runs against the RTL as it stands and fails if the line moved.

| Row | Unit | Reason | Proof |
| --- | --- | --- | --- |
| 11 | csr | The register block only sends CLEAN_ALL, and the map cache reads no field of a CLEAN_ALL but the operation (the microarchitecture, Map operations). The value is compared as the map cache reads it, masked by the operations that use it. | eqy on `bft_csr` and its mutant inside that mask, depth 5 induction per partition: `bash dv/mutants/eqv/run.sh 11` |
| 16 | sched | `susp_opid_reg` is written with `susp_valid_reg` on a SUSPEND and read only while `susp_valid_reg` is set (a RESUME is taken only with `dec_ok`, which needs it). | sby k-induction (depth 2) of a miter of `bft_sched_dieq` and its mutant from reset, every output compared, both copies powered up alike, with pick only under `dec_ok`. The testbench checks that assumption with `a_pick_ok` in unit-sched: `bash dv/mutants/eqv/run.sh 16` |
