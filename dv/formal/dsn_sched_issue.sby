[tasks]
row_formal prove
row_full prove cfg_full
row_cover cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top dsn_sched_issue_props \
cfg_full: -G CFG=dsn_fec_pkg::DSN_CFG_FULL \
prove: -G INVARIANTS=1 \
dsn_fec_pkg.sv dsn_gf_tables_pkg.sv dsn_sched_pkg.sv dsn_sched_issue.sv dsn_sched_issue_props.sv
prep -top dsn_sched_issue_props

[files]
rtl/dsn_fec_pkg.sv
rtl/dsn_gf_tables_pkg.sv
rtl/dsn_sched_pkg.sv
rtl/dsn_sched_issue.sv
dv/formal/dsn_sched_issue_props.sv
