[tasks]
prove
bmc
cover

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 16
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
bmc: abc bmc3
cover: smtbmc yices

[script]
prove: read_slang -D SYNTHESIS --top bf_qm_slice_formal bf_pkg.sv bf_qm_pkg.sv bf_ram_1r1w.sv bf_qm_pool.sv bf_qm_slice.sv bf_qm_slice_formal.sv
bmc: read_slang -D SYNTHESIS --top bf_qm_slice_formal bf_pkg.sv bf_qm_pkg.sv bf_ram_1r1w.sv bf_qm_pool.sv bf_qm_slice.sv bf_qm_slice_formal.sv
cover: read_slang -D SYNTHESIS -D COVER --top bf_qm_slice_formal bf_pkg.sv bf_qm_pkg.sv bf_ram_1r1w.sv bf_qm_pool.sv bf_qm_slice.sv bf_qm_slice_formal.sv
prep -top bf_qm_slice_formal
memory_map
opt -fast

[files]
rtl/pkg/bf_pkg.sv
rtl/qm/bf_qm_pkg.sv
rtl/common/bf_ram_1r1w.sv
rtl/qm/bf_qm_pool.sv
rtl/qm/bf_qm_slice.sv
formal/bf_qm_slice_formal.sv
