[gold]
read_slang --top dsn_rx_deframer ../snapshot/rtl/dsn_fec_pkg.sv ../snapshot/rtl/dsn_rx_deframer.sv
prep -top dsn_rx_deframer
memory_map
sim -clock clk -resetn rst_n -rstlen 2 -n 1 -w

[gate]
read_slang --top dsn_rx_deframer rtl/dsn_fec_pkg.sv rtl/dsn_rx_deframer.sv
prep -top dsn_rx_deframer
memory_map
sim -clock clk -resetn rst_n -rstlen 2 -n 1 -w

[match *]
gold-nomatch s4_frame_tag
gold-nomatch s4_valid
gold-nomatch rs_first
gold-nomatch rs_last
gold-nomatch rs_unprotected
gold-nomatch rs_uncorrectable
gold-nomatch this_mask
gold-nomatch next_mask
gold-nomatch this_bytes
gold-nomatch next_bytes

# Both register arrays take one partition, whose induction smtbmc solves in about a minute,
# where comparison by SAT took half a minute for each of its 264 slices
[partition *]
merge rs_rows block_bad_rows

[strategy arrays]
use sby
engine smtbmc bitwuzla
depth 1
apply dsn_rx_deframer.block_bad_rows

[strategy comb]
use sat
depth 1
noapply dsn_rx_deframer.block_bad_rows
noapply dsn_rx_deframer.tvalid_o
noapply dsn_rx_deframer.tlast_o
noapply dsn_rx_deframer.tuser_o

[strategy reset]
use sby
engine smtbmc bitwuzla
depth 4
apply dsn_rx_deframer.tvalid_o
apply dsn_rx_deframer.tlast_o
apply dsn_rx_deframer.tuser_o
