# The same estimate as syn/psfp_stat.ys with the hierarchy kept, for the
# share of each submodule: yosys -s syn/psfp_stat_units.ys
read_slang -D SYNTHESIS -D BF_RAM_MACROS --allow-toplevel-iface-ports --keep-hierarchy -f rtl/pkg/pkg.f -f rtl/if/if.f -f rtl/common/common.f -f rtl/common/ram_tiles.f -f rtl/psfp/psfp.f -f dv/models/models.f --top bf_psfp --blackboxed-module fakeregfile_128x64 --blackboxed-module fakeregfile_64x64 --blackboxed-module fakeregfile_32x46
hierarchy -top bf_psfp
synth -top bf_psfp
tee -o build/psfp_stat_units.txt stat
