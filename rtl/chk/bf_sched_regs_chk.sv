// Assertions for the decode and answer of the scheduler's register window
module bf_sched_regs_chk
  import bf_pkg::*;
(
    input logic                clk,
    input logic                rst,
    input logic                access,
    input logic                read_wait,
    input logic [NumPorts-1:0] port_access,
    input logic [NumPorts-1:0] list_read
);

  // The high word capture of each port relies on this, because it is taken
  // on every read access of its port without looking at read_wait
  a_access_not_waiting :
  assert property (@(posedge clk) disable iff (rst) access |-> !read_wait)
  else $error("bf_sched_regs: access while a list read waits");

  a_one_port :
  assert property (@(posedge clk) disable iff (rst) $onehot0(port_access))
  else $error("bf_sched_regs: access to more than one port");

  a_list_read_one :
  assert property (@(posedge clk) disable iff (rst) $onehot0(list_read))
  else $error("bf_sched_regs: list read of more than one port");

endmodule
