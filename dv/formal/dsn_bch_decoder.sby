[tasks]
order_full cfg_full
decode_formal
decode_full cfg_full

[options]
mode prove
depth 12

[engines]
order_full: abc pdr
decode_formal: smtbmc bitwuzla
decode_full: smtbmc bitwuzla

[script]
read_slang -D FORMAL --top dsn_bch_decoder_props dsn_fec_pkg.sv dsn_gf_tables_pkg.sv dsn_bch_gf_pkg.sv dsn_bch_locator_t2.sv dsn_bch_locator_t3.sv dsn_bch_decoder.sv dsn_link_pkg.sv dsn_border_decoder_sched.sv dsn_bch_decoder_props.sv \
cfg_full: -G CFG=dsn_fec_pkg::DSN_CFG_FULL \
order_full: -G CHECK_DECODE=0
~order_full: -G CHECK_ORDER=0
prep -top dsn_bch_decoder_props

[files]
rtl/dsn_fec_pkg.sv
rtl/dsn_gf_tables_pkg.sv
rtl/dsn_bch_gf_pkg.sv
rtl/dsn_bch_locator_t2.sv
rtl/dsn_bch_locator_t3.sv
rtl/dsn_bch_decoder.sv
dv/formal/links/dsn_link_pkg.sv
dv/formal/links/dsn_link_defs.svh
dv/formal/links/dsn_border_decoder_sched.sv
dv/formal/dsn_bch_decoder_props.sv
