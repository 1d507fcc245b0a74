rtl/psfp/bf_psfp_gates.sv
rtl/psfp/bf_psfp_meter.sv
rtl/psfp/bf_psfp.sv
