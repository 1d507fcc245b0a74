// Transmission selection of one destination: strict priority per context.
// Each class is express or preemptable, and each context requests the highest
// class that may start among its own heads while its reader is idle. A change
// of the preemption state is taken over only once both contexts have sent
// every frame they were given. The scheduler also keeps the length of every
// class head for the guard band and shapers.
module bf_sched_select
  import bf_pkg::*;
#(
    parameter bit HOST = 1'b0
) (
    input  logic                    clk,
    input  logic                    rst,
    input  logic   [NumClasses-1:0] head_valid,
    input  cell_t                   head_cell          [NumClasses],
    input  logic   [NumClasses-1:0] head_len_valid,
    input  len_t                    head_len           [NumClasses],
    input  logic   [           1:0] reader_idle,
    input  logic   [           1:0] tx_idle,
    input  logic   [NumClasses-1:0] express_class,
    input  logic                    preempt_active,
    input  logic   [NumClasses-1:0] may_start,
    input  logic   [NumClasses-1:0] gates,
    input  logic                    held_rest,
    input  logic                    eof_valid,
    input  cell_t                   eof_head,
    input  len_t                    eof_len,
    output logic                    deq_valid,
    output class_t                  deq_class,
    output logic                    deq_preemptable,
    output logic   [NumClasses-1:0] preemptable_classes,
    output logic   [NumClasses-1:0] length_tracked,
    output logic   [NumClasses-1:0] length_known,
    output len_t                    length             [NumClasses]
);

  localparam int Express = 0;
  localparam int Preemptable = 1;

  // Classes of each context, from a copy of the preemption state that is
  // taken over only while both contexts are idle and have not requested in
  // the two cycles before, so no frame in flight changes its context. Idle
  // covers the reader and, through tx_idle, the edit, the transmit FIFO, the
  // wire and a cut rest at the MAC.
  logic [NumClasses-1:0] tracked;
  logic [NumClasses-1:0] open_classes;
  logic [NumClasses-1:0] candidates;
  logic [NumClasses-1:0] context_classes[2];
  logic [1:0] context_ready;
  logic [1:0] issued_last;
  logic issued_before;
  logic active_used;
  logic [NumClasses-1:0] express_used;
  logic takeover;
  logic [NumClasses-1:0] preemptable_next;
  logic [1:0] settle;
  logic change_seen;
  logic waiting;
  logic express_stopped;
  class_t context_pick[2];

  assign takeover = reader_idle == 2'b11 && tx_idle == 2'b11 && issued_last == 2'b00 &&
      !issued_before && !deq_valid;
  assign preemptable_next = (!HOST && preempt_active) ? ~express_class : '0;

  // A change that moves a class stops the preemptable context until the
  // takeover, and the express context too once the preemptable one is idle,
  // because steady traffic would otherwise keep the port from ever being
  // idle. Both stops are registered, so no input reaches the request here.
  assign change_seen = !takeover && preemptable_next != preemptable_classes;

  always_ff @(posedge clk) begin
    if (rst) begin
      waiting <= 1'b0;
      express_stopped <= 1'b0;
    end else begin
      waiting <= change_seen;
      express_stopped <= change_seen && reader_idle[Preemptable] && tx_idle[Preemptable];
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      active_used  <= 1'b0;
      express_used <= '1;
    end else if (takeover) begin
      active_used  <= !HOST && preempt_active;
      express_used <= express_class;
    end
  end

  // The guard band terms of bf_sched_port take two cycles to follow a class
  // that moves between contexts, so we make no request until they have
  always_ff @(posedge clk) begin
    if (rst) begin
      settle <= '0;
    end else if (takeover && preemptable_next != preemptable_classes) begin
      settle <= 2'd2;
    end else if (settle != '0) begin
      settle <= settle - 2'd1;
    end
  end

  assign preemptable_classes = active_used ? ~express_used : '0;
  // The gate states and held_rest of this cycle join the registered terms
  // here, so a gate edge reaches the pick in the cycle the engine shows it
  assign open_classes = HOST ? '1 : gates & tracked &
      ~(preemptable_classes & {NumClasses{held_rest}});
  assign candidates = head_valid & may_start & open_classes;
  assign context_classes[Express] = candidates & ~preemptable_classes;
  assign context_classes[Preemptable] = candidates & preemptable_classes;

  // Highest class first
  always_comb begin
    for (int k = 0; k < 2; k++) begin
      context_pick[k] = '0;
      for (int c = 0; c < NumClasses; c++) begin
        if (context_classes[k][c]) begin
          context_pick[k] = class_t'(c);
        end
      end
      // The reader drops its idle bit two cycles after a request, and the
      // guard band test of the cycle after a request has not counted it, so
      // the port makes no request in the cycle after one
      context_ready[k] = (|context_classes[k]) && reader_idle[k] && issued_last == 2'b00 &&
          settle == '0 && !(k == Preemptable ? waiting : express_stopped);
    end
  end

  // One request per cycle, express first
  always_comb begin
    deq_valid = |context_ready;
    deq_preemptable = !context_ready[Express];
    deq_class = context_ready[Express] ? context_pick[Express] : context_pick[Preemptable];
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      issued_last   <= '0;
      issued_before <= 1'b0;
    end else begin
      issued_last[Express] <= deq_valid && !deq_preemptable;
      issued_last[Preemptable] <= deq_valid && deq_preemptable;
      issued_before <= |issued_last;
    end
  end


  // Length copy of each head. A copy is taken when a head appears, and an
  // end of frame fills in a length that was unknown at enqueue.
  cell_t tracked_cell[NumClasses];

  assign length_tracked = tracked;

  always_ff @(posedge clk) begin
    if (rst) begin
      tracked <= '0;
      length_known <= '0;
    end else begin
      for (int c = 0; c < NumClasses; c++) begin
        if (deq_valid && deq_class == class_t'(c)) begin
          tracked[c] <= 1'b0;
        end else if (head_valid[c] && !tracked[c]) begin
          tracked[c] <= 1'b1;
          length_known[c] <= head_len_valid[c] || (eof_valid && eof_head == head_cell[c]);
        end else if (tracked[c] && eof_valid && eof_head == tracked_cell[c]) begin
          length_known[c] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NumClasses; c++) begin
      if (head_valid[c] && !tracked[c] && !(deq_valid && deq_class == class_t'(c))) begin
        tracked_cell[c] <= head_cell[c];
        length[c] <= (!head_len_valid[c] && eof_valid && eof_head == head_cell[c]) ?
            eof_len : head_len[c];
      end else if (tracked[c] && !length_known[c] && eof_valid && eof_head == tracked_cell[c]) begin
        length[c] <= eof_len;
      end
    end
  end

endmodule
