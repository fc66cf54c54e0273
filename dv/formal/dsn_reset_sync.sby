[tasks]
stages_2
stages_3

[options]
mode prove
depth 5

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top dsn_reset_sync_props dsn_reset_sync.sv dsn_reset_sync_props.sv \
stages_2: -G STAGES=2
stages_3: -G STAGES=3
prep -top dsn_reset_sync_props

[files]
rtl/dsn_reset_sync.sv
dv/formal/dsn_reset_sync_props.sv
