[tasks]
flips
flips_cover cover

[options]
~cover: mode prove
~cover: depth 4
cover: mode cover
cover: depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top dsn_sched_veto_props dsn_fec_pkg.sv dsn_gf_tables_pkg.sv dsn_sched_pkg.sv dsn_sched_veto.sv dsn_link_pkg.sv dsn_border_decoder_sched.sv dsn_sched_veto_props.sv
prep -top dsn_sched_veto_props

[files]
rtl/dsn_fec_pkg.sv
rtl/dsn_gf_tables_pkg.sv
rtl/dsn_sched_pkg.sv
rtl/dsn_sched_veto.sv
dv/formal/links/dsn_link_pkg.sv
dv/formal/links/dsn_link_defs.svh
dv/formal/links/dsn_border_decoder_sched.sv
dv/formal/dsn_sched_veto_props.sv
