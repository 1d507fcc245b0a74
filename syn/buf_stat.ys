# Generic cell count of bf_buf at full size with the cell RAM left out, run
# from the repository root: yosys -s syn/buf_stat.ys
read_slang -D SYNTHESIS -D BF_RAM_MACROS --allow-toplevel-iface-ports --keep-hierarchy -f rtl/pkg/pkg.f -f rtl/if/if.f -f rtl/common/common.f -f rtl/common/ram_tiles.f -f rtl/buf/bf_buf.f -f dv/models/models.f --top bf_buf --blackboxed-module fakeregfile_128x64 --blackboxed-module fakeregfile_64x64 --blackboxed-module fakeregfile_32x46
hierarchy -top bf_buf
blackbox bf_ram_1r1w$bf_buf.u_cells
synth -flatten -top bf_buf
tee -o build/buf_stat.txt stat
