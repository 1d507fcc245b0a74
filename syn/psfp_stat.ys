# Generic cell count of bf_psfp at full size, register file tiles black-boxed,
# run from the repository root: yosys -s syn/psfp_stat.ys
read_slang -D SYNTHESIS -D BF_RAM_MACROS --allow-toplevel-iface-ports --keep-hierarchy -f rtl/pkg/pkg.f -f rtl/if/if.f -f rtl/common/common.f -f rtl/common/ram_tiles.f -f rtl/psfp/psfp.f -f dv/models/models.f --top bf_psfp --blackboxed-module fakeregfile_128x64 --blackboxed-module fakeregfile_64x64 --blackboxed-module fakeregfile_32x46
hierarchy -top bf_psfp
synth -flatten -top bf_psfp
tee -o build/psfp_stat.txt stat
