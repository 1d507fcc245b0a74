// Queue manager: admission, class queues per destination and reference counts.
// Every slice sees a descriptor in the same cycle, judges its own copy in stage
// 1 and enqueues it in stage 2, so fan-out costs no extra cycles. The count of
// admitted copies plus the writer's reference sets the frame's reference count,
// and writer releases are delayed so that they always follow their descriptor.
module bf_qm
  import bf_pkg::*;
  import bf_qm_pkg::*;
#(
    parameter int CELLS = CellsMax,
    parameter int QUEUE_ENTRIES = QueueEntriesMax
) (
    input  logic            clk,
    input  logic            rst,
           bf_desc_if.dst   desc_in,
           bf_eof_if.dst    eof,
           bf_ref_if.dst    ref_in,
           bf_free_if.src   free_out,
           bf_egress_if.qm  egress   [NumDest],
           bf_cfg_if.dst    cfg,
           bf_pstate_if.dst pstate,
           bf_reg_if.dev    regs,
           bf_cnt_if.src    cnt,
    output logic            init_busy
);

  localparam int EntryW = $bits(entry_t);
  localparam int HostEntryW = $bits(host_entry_t);
  localparam int EofDelay = 3;

  // Thresholds and usage
  logic [LimitW-1:0] class_min[NumDest][NumClasses];
  logic [LimitW-1:0] class_max[NumDest][NumClasses];
  logic [LimitW-1:0] port_max[NumDest];
  logic [LimitW-1:0] shared_size;
  logic [SharedUsedW-1:0] shared_used;
  logic [ClassUsedW-1:0] class_used[NumDest][NumClasses];
  logic [PortUsedW-1:0] port_used[NumDest];
  logic [$clog2(QUEUE_ENTRIES):0] entries_used[NumDest];
  logic signed [ChargeDeltaW-1:0] shared_delta[NumDest];

  // Stage 1
  logic s1_valid;
  desc_t s1_desc;

  always_ff @(posedge clk) begin
    if (rst) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= desc_in.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (desc_in.valid) begin
      s1_desc <= desc_in.desc;
    end
  end

  // Charge: the frame's cells, or the ingress port's maximum frame, which
  // bounds the frame. The trim is signed, so an oversize frame that was
  // written past that bound still leaves the counters exact.
  logic [ChargeW-1:0] max_frame_cells[NumPorts];
  logic [ChargeW-1:0] ingress_max_cells;
  logic [ChargeW-1:0] charge;
  logic [SharedUsedW:0] shared_need;
  logic shared_room;

  always_ff @(posedge clk) begin
    for (int p = 0; p < NumPorts; p++) begin
      max_frame_cells[p] <= ChargeW'(((LenW + 2)'(cfg.port_cfg[p].max_frame_len) +
                                      (LenW + 2)'(CellBytes - 1)) >> $clog2(CellBytes));
    end
  end

  assign ingress_max_cells = (s1_desc.ctx == ctx_t'(HostCtx)) ? ChargeW'(MaxFrameCells) :
      max_frame_cells[s1_desc.ctx[PortW:1]];

  assign charge = s1_desc.len_valid ? ChargeW'(s1_desc.cells) : ingress_max_cells;
  assign shared_need = (SharedUsedW + 1)'(shared_used) + (SharedUsedW + 1)'(charge);
  assign shared_room = shared_need <= (SharedUsedW + 1)'(shared_size);

  // Copy of the entry per destination
  entry_t copy_entry[NumDest];
  host_entry_t host_copy;
  class_t copy_class[NumDest];

  always_comb begin
    for (int d = 0; d < NumDest; d++) begin
      copy_entry[d] = '{
          head: s1_desc.head,
          ctx: s1_desc.ctx,
          len_valid: s1_desc.len_valid,
          len: s1_desc.len,
          ct: s1_desc.ct[d],
          elig: s1_desc.elig,
          prio: s1_desc.prio,
          vid: s1_desc.vid,
          untag: 1'b0,
          vlan_valid: s1_desc.vlan_valid,
          pcp: s1_desc.pcp,
          yellow: s1_desc.yellow,
          l2_len: s1_desc.l2_len,
          rtag_op: s1_desc.rtag_op,
          seq: s1_desc.seq,
          ts_request: s1_desc.ts_request,
          ts_tag: s1_desc.ts_tag
      };
      if (d < NumPorts) begin
        copy_entry[d].untag = s1_desc.untag[d];
        copy_class[d] = s1_desc.tclass[ClassW*d+:ClassW];
      end else begin
        copy_class[d] = class_t'(s1_desc.prio);
      end
    end
    host_copy = '{
        entry: copy_entry[HostDest],
        rx_ts: s1_desc.rx_ts,
        sid_valid: s1_desc.sid_valid,
        sid: s1_desc.sid,
        reason: s1_desc.reason
    };
  end

  // Stage 2
  logic s2_valid;
  cell_t s2_head;
  logic s2_writer_ref;
  logic [NumDest-1:0] admitted;
  logic [NumDest-1:0] refused;
  logic [RefCountW-1:0] copies;

  always_ff @(posedge clk) begin
    if (rst) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_head <= s1_desc.head;
      s2_writer_ref <= s1_desc.writer_ref;
    end
  end

  always_comb begin
    copies = RefCountW'(s2_writer_ref);
    for (int d = 0; d < NumDest; d++) begin
      copies = copies + RefCountW'(admitted[d]);
    end
  end

  // Writer release, delayed to follow the set of its own descriptor
  logic [EofDelay-1:0] eof_valid;
  eof_t eof_delayed[EofDelay];

  always_ff @(posedge clk) begin
    if (rst) begin
      eof_valid <= '0;
    end else begin
      eof_valid <= {eof_valid[EofDelay-2:0], eof.valid};
    end
  end

  always_ff @(posedge clk) begin
    eof_delayed[0] <= eof.eof;
    for (int k = 1; k < EofDelay; k++) begin
      eof_delayed[k] <= eof_delayed[k-1];
    end
  end

  // Slices
  for (genvar d = 0; d < NumDest; d++) begin : g_slice
    if (d == HostDest) begin : g_host
      logic [HostEntryW-1:0] head_payload[NumClasses];
      logic [HostEntryW-1:0] out_payload;
      host_entry_t out_host;

      bf_qm_slice #(
          .QUEUE_ENTRIES(QUEUE_ENTRIES),
          .PAYLOAD_W    (HostEntryW)
      ) u_slice (
          .clk            (clk),
          .rst            (rst),
          .admit_valid    (s1_valid && s1_desc.dest[d]),
          .admit_class    (copy_class[d]),
          .admit_charge   (charge),
          .admit_complete (s1_desc.len_valid),
          .admit_ctx      (s1_desc.ctx),
          .admit_head     (s1_desc.head),
          .admit_payload  (host_copy),
          .shared_room    (shared_room),
          .class_min      (class_min[d]),
          .class_max      (class_max[d]),
          .port_max       (port_max[d]),
          .enq_admitted   (admitted[d]),
          .enq_refused    (refused[d]),
          .trim_valid     (eof_valid[EofDelay-1]),
          .trim_ctx       (eof_delayed[EofDelay-1].ctx),
          .trim_head      (eof_delayed[EofDelay-1].head),
          .trim_cells     (eof_delayed[EofDelay-1].cells),
          .deq_valid      (egress[d].deq_valid),
          .deq_class      (egress[d].deq_class),
          .deq_preemptable(egress[d].deq_preemptable),
          .head_valid     (egress[d].head_valid),
          .head_payload   (head_payload),
          .out_valid      (egress[d].out_valid),
          .out_preemptable(egress[d].out_preemptable),
          .out_payload    (out_payload),
          .shared_delta   (shared_delta[d]),
          .class_used     (class_used[d]),
          .port_used      (port_used[d]),
          .entries_used   (entries_used[d])
      );

      assign out_host = host_entry_t'(out_payload);
      assign egress[d].out_host = out_host;
      assign egress[d].out_entry = out_host.entry;

      // The entry is the leading field of a host entry
      for (genvar c = 0; c < NumClasses; c++) begin : g_head
        assign egress[d].head[c] = entry_t'(head_payload[c][HostEntryW-1-:EntryW]);
      end
    end else begin : g_port
      logic [EntryW-1:0] head_payload[NumClasses];
      logic [EntryW-1:0] out_payload;

      bf_qm_slice #(
          .QUEUE_ENTRIES(QUEUE_ENTRIES),
          .PAYLOAD_W    (EntryW)
      ) u_slice (
          .clk            (clk),
          .rst            (rst),
          .admit_valid    (s1_valid && s1_desc.dest[d]),
          .admit_class    (copy_class[d]),
          .admit_charge   (charge),
          .admit_complete (s1_desc.len_valid),
          .admit_ctx      (s1_desc.ctx),
          .admit_head     (s1_desc.head),
          .admit_payload  (copy_entry[d]),
          .shared_room    (shared_room),
          .class_min      (class_min[d]),
          .class_max      (class_max[d]),
          .port_max       (port_max[d]),
          .enq_admitted   (admitted[d]),
          .enq_refused    (refused[d]),
          .trim_valid     (eof_valid[EofDelay-1]),
          .trim_ctx       (eof_delayed[EofDelay-1].ctx),
          .trim_head      (eof_delayed[EofDelay-1].head),
          .trim_cells     (eof_delayed[EofDelay-1].cells),
          .deq_valid      (egress[d].deq_valid),
          .deq_class      (egress[d].deq_class),
          .deq_preemptable(egress[d].deq_preemptable),
          .head_valid     (egress[d].head_valid),
          .head_payload   (head_payload),
          .out_valid      (egress[d].out_valid),
          .out_preemptable(egress[d].out_preemptable),
          .out_payload    (out_payload),
          .shared_delta   (shared_delta[d]),
          .class_used     (class_used[d]),
          .port_used      (port_used[d]),
          .entries_used   (entries_used[d])
      );

      assign egress[d].out_entry = entry_t'(out_payload);
      assign egress[d].out_host = '{
              entry: entry_t'(out_payload),
              rx_ts: '0,
              sid_valid: 1'b0,
              sid: '0,
              reason: DROP_NONE
          };

      for (genvar c = 0; c < NumClasses; c++) begin : g_head
        assign egress[d].head[c] = entry_t'(head_payload[c]);
      end
    end
  end

  // Shared pool usage
  logic signed [SharedUsedW-1:0] shared_change;

  always_comb begin
    shared_change = '0;
    for (int d = 0; d < NumDest; d++) begin
      shared_change = shared_change + SharedUsedW'(shared_delta[d]);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      shared_used <= '0;
    end else begin
      shared_used <= shared_used + shared_change;
    end
  end

  // Reference counts
  bf_qm_refcount #(
      .CELLS(CELLS)
  ) u_refcount (
      .clk          (clk),
      .rst          (rst),
      .set_valid    (s2_valid),
      .set_head     (s2_head),
      .set_value    (copies),
      .release_valid(eof_valid[EofDelay-1]),
      .release_head (eof_delayed[EofDelay-1].head),
      .ref_valid    (ref_in.valid),
      .ref_ready    (ref_in.ready),
      .ref_update   (ref_in.update),
      .free_valid   (free_out.valid),
      .free_ready   (free_out.ready),
      .free_head    (free_out.head)
  );

  // Registers
  bf_qm_regs #(
      .QUEUE_ENTRIES(QUEUE_ENTRIES)
  ) u_regs (
      .clk         (clk),
      .rst         (rst),
      .regs        (regs),
      .class_min   (class_min),
      .class_max   (class_max),
      .port_max    (port_max),
      .shared_size (shared_size),
      .class_used  (class_used),
      .port_used   (port_used),
      .entries_used(entries_used),
      .shared_used (shared_used)
  );

  // Drop counts
  // Group 0 is the total and group k + 1 class k. The destination turns
  // fastest, so consecutive events go to different destinations.
  localparam int DropGroups = NumClasses + 1;
  localparam int DestW = $clog2(NumDest);
  localparam int GroupW = $clog2(DropGroups);
  localparam int ClassDropW = 8;

  class_t s2_class[NumDest];
  logic [15:0] drop_total[NumDest];
  logic [ClassDropW-1:0] drop_class[NumDest][NumClasses];
  logic [DestW-1:0] drop_dest;
  logic [GroupW-1:0] drop_group;
  logic [15:0] drop_value;
  class_t drop_class_index;

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      for (int d = 0; d < NumDest; d++) begin
        s2_class[d] <= copy_class[d];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      drop_dest  <= '0;
      drop_group <= '0;
    end else begin
      if (drop_dest == DestW'(NumDest - 1)) begin
        drop_dest  <= '0;
        drop_group <= (drop_group == GroupW'(DropGroups - 1)) ? '0 : drop_group + 1'b1;
      end else begin
        drop_dest <= drop_dest + 1'b1;
      end
    end
  end

  assign drop_class_index = class_t'(drop_group - 1'b1);
  assign drop_value = (drop_group == '0) ? drop_total[drop_dest] :
      16'(drop_class[drop_dest][drop_class_index]);

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int d = 0; d < NumDest; d++) begin
        drop_total[d] <= '0;
        for (int c = 0; c < NumClasses; c++) begin
          drop_class[d][c] <= '0;
        end
      end
    end else begin
      for (int d = 0; d < NumDest; d++) begin
        if (drop_group == '0 && drop_dest == DestW'(d)) begin
          drop_total[d] <= 16'(refused[d]);
        end else begin
          drop_total[d] <= drop_total[d] + 16'(refused[d]);
        end
        for (int c = 0; c < NumClasses; c++) begin
          if (drop_group == GroupW'(c + 1) && drop_dest == DestW'(d)) begin
            drop_class[d][c] <= ClassDropW'(refused[d] && s2_class[d] == class_t'(c));
          end else begin
            drop_class[d][c] <= drop_class[d][c] +
                ClassDropW'(refused[d] && s2_class[d] == class_t'(c));
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      cnt.valid <= 1'b0;
    end else begin
      cnt.valid <= drop_value != '0;
    end
  end

  always_ff @(posedge clk) begin
    cnt.counter <= (drop_group == '0) ? CNT_DROP_ADMISSION :
        6'(CNT_DROP_CLASS0) + 6'(drop_class_index);
    cnt.index   <= StreamW'(drop_dest);
    cnt.amount  <= drop_value;
  end

  // The entry pools hand out never-used entries from a counter first, so
  // there is no sweep and the unit is ready one cycle after reset.
  always_ff @(posedge clk) begin
    if (rst) begin
      init_busy <= 1'b1;
    end else begin
      init_busy <= 1'b0;
    end
  end

endmodule
