// bf_frer and its interfaces, after clk, rst and Streams

logic init_busy;
logic irq;

bf_beat_if beat_in ();
bf_beat_if beat_out ();
bf_mgmt_if mgmt_req ();
bf_time_if time_base ();
bf_cfg_if cfg ();
bf_reg_if regs ();
bf_cnt_if cnt ();

bf_frer #(
    .STREAMS(Streams)
) dut (
    .clk      (clk),
    .rst      (rst),
    .beat_in  (beat_in),
    .beat_out (beat_out),
    .mgmt_req (mgmt_req),
    .time_base(time_base),
    .cfg      (cfg),
    .regs     (regs),
    .cnt      (cnt),
    .init_busy(init_busy),
    .irq      (irq)
);

// Inputs idle and every setting cleared
function automatic void idle_inputs();
  beat_in.valid = 1'b0;
  beat_in.beat = '0;
  mgmt_req.ready = 1'b0;
  regs.req = 1'b0;
  regs.we = 1'b0;
  regs.addr = '0;
  regs.wdata = '0;
  regs.wstrb = '0;
  time_base.phc_ns = '0;
  time_base.phc_frac = '0;
  time_base.phc_ahead_ns = '0;
  time_base.tick = '0;
  time_base.tick_gray = '0;
  time_base.step = 1'b0;
  cfg.global_cfg = '0;
  for (int p = 0; p < NumPorts; p++) cfg.port_cfg[p] = '0;
endfunction
