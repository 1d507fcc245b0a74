rtl/common/bf_sync.sv
rtl/common/bf_sync_pulse.sv
dv/unit/sync_pulse/tb_sync_pulse.sv
