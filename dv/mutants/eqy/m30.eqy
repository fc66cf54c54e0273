[gold]
read_slang --top dsn_tx_gearbox ../snapshot/rtl/dsn_fec_pkg.sv ../snapshot/rtl/dsn_tx_overhead.sv ../snapshot/rtl/dsn_tx_gearbox.sv
prep -top dsn_tx_gearbox
flatten
memory_map
sim -clock clk -resetn rst_n -rstlen 2 -n 1 -w

[gate]
read_slang --top dsn_tx_gearbox rtl/dsn_fec_pkg.sv rtl/dsn_tx_overhead.sv rtl/dsn_tx_gearbox.sv
prep -top dsn_tx_gearbox
flatten
memory_map
sim -clock clk -resetn rst_n -rstlen 2 -n 1 -w

[match *]
gold-nomatch u_overhead.chain
gold-nomatch u_overhead.chain_now
gold-nomatch u_overhead.chain_start_o
gold-nomatch chain_start
gold-nomatch u_overhead.first
gold-nomatch u_overhead.mf_start
gold-nomatch u_overhead.mfas
gold-nomatch u_overhead.mfas_o
gold-nomatch u_overhead.bytes_o
gold-nomatch oh_bytes
gold-nomatch mfas
gold-nomatch word_index
gold-nomatch at_start
gold-nomatch u_overhead.at_start_i
gold-nomatch u_overhead.take_i
gold-nomatch frame_end
gold-nomatch u_overhead.frame_end_i

# The partitions that hold chain_start go first to PDR with generalization, which proves
# them in seconds. The strategy is kept off the others, where ABC stopped on an internal
# assertion in two of three runs. Plain PDR takes what is left, or what it failed on.
[strategy comb]
use sat
depth 1
noapply dsn_tx_gearbox.enc_word
noapply dsn_tx_gearbox.enc_word.0
noapply dsn_tx_gearbox.enc_word.1
noapply dsn_tx_gearbox.enc_word.2
noapply dsn_tx_gearbox.enc_word.10
noapply dsn_tx_gearbox.enc_word.530

[strategy chain]
use sby
engine abc pdr -n -c
timeout 300
apply dsn_tx_gearbox.enc_word
apply dsn_tx_gearbox.enc_word.0
apply dsn_tx_gearbox.enc_word.1
apply dsn_tx_gearbox.enc_word.2
apply dsn_tx_gearbox.enc_word.10
apply dsn_tx_gearbox.enc_word.530

[strategy reset]
use sby
engine abc pdr
timeout 600
