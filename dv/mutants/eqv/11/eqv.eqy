[gold]
read_slang -I. -DCSR_MODULE=bft_csr bft_fifo.v bft_csr.v seen.sv --top csr_seen
prep -top csr_seen
flatten

[gate]
read_slang -I. -DCSR_MODULE=bft_csr_mutant bft_fifo.v gate.v seen.sv --top csr_seen
prep -top csr_seen
flatten

[strategy sat]
use sat
depth 5

# the raw value is no equivalence point, only the value as read
[match *]
gold-nomatch csr_map_value
gate-nomatch csr_map_value
gold-nomatch csr.csr_map_value
gate-nomatch csr.csr_map_value
