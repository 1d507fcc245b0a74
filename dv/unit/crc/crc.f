+incdir+dv/unit/common
rtl/common/bf_crc32_d64.sv
dv/unit/crc/tb_crc.sv
