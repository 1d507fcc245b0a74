// bf_psfp and its interfaces, after clk, rst and Streams

logic init_busy;
logic irq_gate;

bf_beat_if beat_in ();
bf_beat_if beat_out ();
bf_event_if sdu_viol ();
bf_time_if time_base ();
bf_cfg_if cfg ();
bf_reg_if regs ();
bf_cnt_if cnt ();
bf_cnt_if cnt_color ();

bf_psfp #(
    .STREAMS(Streams)
) dut (
    .clk      (clk),
    .rst      (rst),
    .beat_in  (beat_in),
    .beat_out (beat_out),
    .sdu_viol (sdu_viol),
    .time_base(time_base),
    .cfg      (cfg),
    .regs     (regs),
    .cnt      (cnt),
    .cnt_color(cnt_color),
    .irq_gate (irq_gate),
    .init_busy(init_busy)
);

// Inputs idle, apart from time_base and cfg
function automatic void idle_inputs();
  beat_in.valid = 1'b0;
  beat_in.beat = '0;
  sdu_viol.valid = 1'b0;
  sdu_viol.index = '0;
  regs.req = 1'b0;
  regs.we = 1'b0;
  regs.addr = '0;
  regs.wdata = '0;
  regs.wstrb = '0;
endfunction
