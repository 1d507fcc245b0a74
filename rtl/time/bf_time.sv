// Time unit: PHC, local tick, capture mapping, two-step queues and PPS
module bf_time
  import bf_pkg::*;
(
    input  logic              clk,
    input  logic              rst,
           bf_time_if.src     time_base,
           bf_tsmap_if.server tsmap,
           bf_txcap_if.dst    txcap,
           bf_txts_if.src     txts,
           bf_reg_if.dev      regs,
    output logic              pps_out,
    output logic              irq
);

  // Cycles by which phc_ahead_ns leads phc_ns
  localparam int LookAhead = 4;
  localparam int IncNsW = 4;
  localparam int History = 1024;
  localparam int LogSlots = 5;
  localparam int IncW = IncNsW + PhcFracW;
  localparam int TxtsDepth = 4;
  localparam int TxtsLevelW = $clog2(TxtsDepth + 1);

  // Register window outputs
  logic                                             inc_write;
  logic  [         IncNsW-1:0]                      inc_ns;
  logic  [       PhcFracW-1:0]                      inc_frac;
  logic                                             step_write;
  logic  [         PhcNsW-1:0]                      step_delta;
  logic                                             set_write;
  logic  [         PhcNsW-1:0]                      set_ns;
  logic  [       PhcFracW-1:0]                      set_frac;
  logic  [                7:0]                      rx_delay;
  logic  [                7:0]                      tx_delay;
  logic  [       NumPorts-1:0][               31:0] rx_latency;
  logic  [       NumPorts-1:0][               31:0] tx_latency;
  logic                                             pps_enable;
  logic  [               31:0]                      pps_width;
  logic  [               31:0]                      pps_period;
  logic                                             pps_target_write;
  logic  [         PhcNsW-1:0]                      pps_target_value;

  // Time base
  logic                                             busy;
  logic  [         PhcNsW-1:0]                      phc_ns;
  logic  [       PhcFracW-1:0]                      phc_frac;
  logic  [         PhcNsW-1:0]                      phc_ahead_ns;
  tick_t                                            tick;
  tick_t                                            tick_gray;
  logic                                             step;
  logic                                             landing;
  logic  [         IncNsW-1:0]                      inc_ns_used;
  logic  [       PhcFracW-1:0]                      inc_frac_used;

  // Command log
  logic  [       LogSlots-1:0]                      slot_valid;
  tick_t [       LogSlots-1:0]                      slot_tick;
  logic  [       LogSlots-1:0][PhcNsW+PhcFracW-1:0] slot_phc;
  logic  [       LogSlots-1:0][           IncW-1:0] slot_inc;
  logic  [PhcNsW+PhcFracW-1:0]                      now_phc;
  logic  [           IncW-1:0]                      now_inc;

  // Mapping results
  logic                                             rx_clamped;
  logic                                             tx_valid;
  logic  [         PhcNsW-1:0]                      tx_ts;
  logic                                             tx_clamped;
  port_t                                            tx_port_line     [TsMapLatency];
  logic  [               15:0]                      tx_tag_line      [TsMapLatency];
  logic  [       NumPorts-1:0][     TxtsLevelW-1:0] txts_level;
  logic  [       NumPorts-1:0]                      txts_drop;

  logic  [         PhcNsW-1:0]                      pps_target;
  logic                                             pps_rise;

  bf_time_regs #(
      .INC_NS_W(IncNsW),
      .LEVEL_W (TxtsLevelW)
  ) u_regs (
      .clk             (clk),
      .rst             (rst),
      .regs            (regs),
      .phc_ns          (phc_ns),
      .phc_frac        (phc_frac),
      .busy            (busy),
      .inc_write       (inc_write),
      .inc_ns          (inc_ns),
      .inc_frac        (inc_frac),
      .step_write      (step_write),
      .step_delta      (step_delta),
      .set_write       (set_write),
      .set_ns          (set_ns),
      .set_frac        (set_frac),
      .rx_delay        (rx_delay),
      .tx_delay        (tx_delay),
      .rx_latency      (rx_latency),
      .tx_latency      (tx_latency),
      .rx_clamped      (rx_clamped),
      .tx_clamped      (tx_clamped),
      .txts_level      (txts_level),
      .txts_drop       (txts_drop),
      .pps_enable      (pps_enable),
      .pps_width       (pps_width),
      .pps_period      (pps_period),
      .pps_target_write(pps_target_write),
      .pps_target_value(pps_target_value),
      .pps_target      (pps_target),
      .pps_rise        (pps_rise),
      .irq             (irq)
  );

  bf_time_phc #(
      .LOOK_AHEAD(LookAhead),
      .INC_NS_W  (IncNsW)
  ) u_phc (
      .clk          (clk),
      .rst          (rst),
      .inc_write    (inc_write),
      .inc_ns       (inc_ns),
      .inc_frac     (inc_frac),
      .step_write   (step_write),
      .step_delta   (step_delta),
      .set_write    (set_write),
      .set_ns       (set_ns),
      .set_frac     (set_frac),
      .busy         (busy),
      .phc_ns       (phc_ns),
      .phc_frac     (phc_frac),
      .phc_ahead_ns (phc_ahead_ns),
      .tick         (tick),
      .tick_gray    (tick_gray),
      .step         (step),
      .landing      (landing),
      .inc_ns_used  (inc_ns_used),
      .inc_frac_used(inc_frac_used)
  );

  assign time_base.phc_ns = phc_ns;
  assign time_base.phc_frac = phc_frac;
  assign time_base.phc_ahead_ns = phc_ahead_ns;
  assign time_base.tick = tick;
  assign time_base.tick_gray = tick_gray;
  assign time_base.step = step;
  assign tsmap.rx_delay = rx_delay;

  bf_time_log #(
      .SLOTS   (LogSlots),
      .INC_NS_W(IncNsW)
  ) u_log (
      .clk       (clk),
      .rst       (rst),
      .tick      (tick),
      .phc_ns    (phc_ns),
      .phc_frac  (phc_frac),
      .landing   (landing),
      .slot_valid(slot_valid),
      .slot_tick (slot_tick),
      .slot_phc  (slot_phc),
      .slot_inc  (slot_inc),
      .now_phc   (now_phc),
      .now_inc   (now_inc)
  );

  // Receive capture mapping
  bf_time_map #(
      .HISTORY (History),
      .INC_NS_W(IncNsW),
      .SLOTS   (LogSlots)
  ) u_rx_map (
      .clk        (clk),
      .rst        (rst),
      .tick       (tick),
      .phc_ns     (phc_ns),
      .phc_frac   (phc_frac),
      .inc_ns     (inc_ns_used),
      .inc_frac   (inc_frac_used),
      .landing    (landing),
      .slot_valid (slot_valid),
      .slot_tick  (slot_tick),
      .slot_phc   (slot_phc),
      .slot_inc   (slot_inc),
      .now_phc    (now_phc),
      .now_inc    (now_inc),
      .delay      (rx_delay),
      .latency    (rx_latency),
      .req_valid  (tsmap.req_valid),
      .req_port   (tsmap.req_port),
      .req_cap    (tsmap.req_cap),
      .rsp_valid  (tsmap.rsp_valid),
      .rsp_ts     (tsmap.rsp_ts),
      .rsp_clamped(rx_clamped)
  );

  // Transmit capture mapping
  bf_time_map #(
      .HISTORY (History),
      .INC_NS_W(IncNsW),
      .SLOTS   (LogSlots)
  ) u_tx_map (
      .clk        (clk),
      .rst        (rst),
      .tick       (tick),
      .phc_ns     (phc_ns),
      .phc_frac   (phc_frac),
      .inc_ns     (inc_ns_used),
      .inc_frac   (inc_frac_used),
      .landing    (landing),
      .slot_valid (slot_valid),
      .slot_tick  (slot_tick),
      .slot_phc   (slot_phc),
      .slot_inc   (slot_inc),
      .now_phc    (now_phc),
      .now_inc    (now_inc),
      .delay      (tx_delay),
      .latency    (tx_latency),
      .req_valid  (txcap.valid),
      .req_port   (txcap.txcap.port),
      .req_cap    (txcap.txcap.cap),
      .rsp_valid  (tx_valid),
      .rsp_ts     (tx_ts),
      .rsp_clamped(tx_clamped)
  );

  always_ff @(posedge clk) begin
    tx_port_line[0] <= txcap.txcap.port;
    tx_tag_line[0]  <= txcap.txcap.tag;
    for (int k = 1; k < TsMapLatency; k++) begin
      tx_port_line[k] <= tx_port_line[k-1];
      tx_tag_line[k]  <= tx_tag_line[k-1];
    end
  end

  // Two-step queues
  bf_time_txts #(
      .DEPTH  (TxtsDepth),
      .LEVEL_W(TxtsLevelW)
  ) u_txts (
      .clk     (clk),
      .rst     (rst),
      .in_valid(tx_valid),
      .in_port (tx_port_line[TsMapLatency-1]),
      .in_tag  (tx_tag_line[TsMapLatency-1]),
      .in_ts   (tx_ts),
      .txts    (txts),
      .level   (txts_level),
      .drop    (txts_drop)
  );

  bf_time_pps #(
      .LOOK_AHEAD(LookAhead)
  ) u_pps (
      .clk         (clk),
      .rst         (rst),
      .phc_ahead_ns(phc_ahead_ns),
      .step        (step),
      .enable      (pps_enable),
      .target_write(pps_target_write),
      .target_value(pps_target_value),
      .width       (pps_width),
      .period      (pps_period),
      .target      (pps_target),
      .rise        (pps_rise),
      .pps_out     (pps_out)
  );

endmodule
