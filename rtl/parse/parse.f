rtl/parse/bf_parse_pkg.sv
rtl/parse/bf_parse_extract.sv
rtl/parse/bf_parse_arb.sv
rtl/parse/bf_parse_sid_key.sv
rtl/parse/bf_parse_sid_stash.sv
rtl/parse/bf_parse_sid_ways.sv
rtl/parse/bf_parse_sid_lookup.sv
rtl/parse/bf_parse_sid.sv
rtl/parse/bf_parse_regs.sv
rtl/parse/bf_parse.sv
