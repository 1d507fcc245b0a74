# Raise the resizer's buffer limit for timing repair in CTS and global route

# Every unit input has a minimum delay of 0 against an ideal clock edge, while
# its flops see the whole clock tree, so hold repair puts buffers behind most
# input bits. The default limit of 20 % of the instances stops that repair with
# an error in small blocks.
rename repair_timing_helper flow_repair_timing_helper
proc repair_timing_helper {args} {
  flow_repair_timing_helper -max_buffer_percent $::env(PNR_MAX_BUFFER_PERCENT) {*}$args
}
