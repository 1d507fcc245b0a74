// Assertions for transmission selection of one destination
module bf_sched_select_chk
  import bf_pkg::*;
#(
    parameter bit HOST = 1'b0
) (
    input logic                    clk,
    input logic                    rst,
    input logic   [NumClasses-1:0] head_valid,
    input logic   [NumClasses-1:0] may_start,
    input logic   [NumClasses-1:0] gates,
    input logic                    held_rest,
    input logic   [NumClasses-1:0] length_tracked,
    input logic   [NumClasses-1:0] preemptable_classes,
    input logic   [           1:0] reader_idle,
    input logic   [           1:0] tx_idle,
    input logic                    waiting,
    input logic                    express_stopped,
    input logic                    deq_valid,
    input class_t                  deq_class,
    input logic                    deq_preemptable
);

  logic [1:0] issued_last;
  logic [NumClasses-1:0] allowed;

  assign allowed = HOST ? head_valid & may_start :
      head_valid & may_start & gates & length_tracked &
      ~(preemptable_classes & {NumClasses{held_rest}});

  always_ff @(posedge clk) begin
    if (rst) begin
      issued_last <= '0;
    end else begin
      issued_last <= {deq_valid && deq_preemptable, deq_valid && !deq_preemptable};
    end
  end

  a_head_present :
  assert property (@(posedge clk) disable iff (rst)
                   deq_valid |-> head_valid[deq_class] && may_start[deq_class])
  else $error("bf_sched_select: request for class %0d without a head that may start", deq_class);

  a_reader_idle :
  assert property (@(posedge clk) disable iff (rst) deq_valid |-> reader_idle[deq_preemptable])
  else $error("bf_sched_select: request for a busy reader");

  a_not_twice :
  assert property (@(posedge clk) disable iff (rst) deq_valid |-> !issued_last[deq_preemptable])
  else $error("bf_sched_select: context requested in two cycles in a row");

  a_context_of_class :
  assert property (@(posedge clk) disable iff (rst)
                   deq_valid |-> deq_preemptable == preemptable_classes[deq_class])
  else $error("bf_sched_select: class %0d sent to the wrong context", deq_class);

  a_no_higher_class :
  assert property (@(posedge clk) disable iff (rst)
                   deq_valid |-> ((allowed &
                                   (deq_preemptable ? preemptable_classes : ~preemptable_classes)) >>
                                  deq_class) <= 1)
  else $error("bf_sched_select: class %0d picked over a higher one", deq_class);

  a_gate_open :
  assert property (@(posedge clk) disable iff (rst) deq_valid |-> gates[deq_class])
  else $error("bf_sched_select: class %0d requested behind a closed gate", deq_class);

  a_held_rest_stops_preemptable :
  assert property (@(posedge clk) disable iff (rst) held_rest |-> !(deq_valid && deq_preemptable))
  else $error("bf_sched_select: preemptable request while the MAC holds a cut rest");

  if (!HOST) begin : g_port
    a_length_tracked :
    assert property (@(posedge clk) disable iff (rst) deq_valid |-> length_tracked[deq_class])
    else $error("bf_sched_select: class %0d requested before its length copy", deq_class);

    // A class changes context only while nothing of either context is on its
    // way to the wire, so no frame is cut for it or overtaken by it
    a_split_changes_idle :
    assert property (@(posedge clk) disable iff (rst) preemptable_classes != $past(
        preemptable_classes
    ) |-> $past(
        rst || (reader_idle == 2'b11 && tx_idle == 2'b11)
    ))
    else $error("bf_sched_select: class split changed while a context was busy");

    a_waiting_stops_preemptable :
    assert property (@(posedge clk) disable iff (rst) waiting |-> !(deq_valid && deq_preemptable))
    else $error("bf_sched_select: preemptable request while a change waits");

    a_express_stopped :
    assert property (@(posedge clk) disable iff (rst) express_stopped |-> waiting && !deq_valid)
    else $error("bf_sched_select: request while a change waits on a drained port");

    c_express_while_waiting :
    cover property (@(posedge clk) disable iff (rst) waiting && deq_valid);

    c_takeover_after_wait :
    cover property (@(posedge clk) disable iff (rst) waiting ##1 !waiting);
  end

  if (HOST) begin : g_host
    a_host_express :
    assert property (@(posedge clk) disable iff (rst) deq_valid |-> !deq_preemptable)
    else $error("bf_sched_select: host request on the preemptable context");
  end

endmodule
