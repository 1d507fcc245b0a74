// bf_mac_port with its resets, tick and settings, after its three clocks

// The testbench gives PreemptEnable, VerifyEnable and VerifyTime, and drives
// every tx_* input of both contexts.

logic rst = 1'b1;
logic rx_rst = 1'b1;
logic tx_rst = 1'b1;
logic [63:0] rxd = {8{8'h07}};
logic [7:0] rxc = 8'hFF;
tick_t tick = '0;
tick_t tick_gray;
always @(posedge clk) tick <= tick + 1'b1;
assign tick_gray = tick ^ (tick >> 1);

// Settings
logic [LenW:0] max_len = (LenW + 1)'(1522);
logic preempt_enable = PreemptEnable;
logic verify_enable = VerifyEnable;
logic [1:0] add_frag_size = 2'd0;
logic [VerifyTimeW-1:0] verify_time = VerifyTimeW'(VerifyTime);
logic hold = 1'b0;
logic tx_enable = 1'b1;
logic held_rest;
logic preempt_active;
logic [1:0] verify_status;
logic verify_changed;

// Core side of both contexts
logic [1:0] rx_valid;
logic [1:0] rx_sop;
logic [1:0] rx_eop;
logic [1:0][63:0] rx_data;
logic [1:0][3:0] rx_nbytes;
rx_status_t [1:0] rx_status;
cap_t [1:0] rx_cap;
logic [1:0] rx_active;
logic [1:0] tx_valid;
logic [1:0] tx_ready;
logic [1:0] tx_sop;
logic [1:0] tx_eop;
logic [1:0][63:0] tx_data;
logic [1:0][3:0] tx_nbytes;
logic [1:0] tx_stomp;
logic [1:0] tx_ct;
logic [1:0] tx_ts_request;
logic [1:0][15:0] tx_ts_tag;
logic [1:0] tx_busy = 2'b00;
logic [1:0] tx_active;
logic [1:0] tx_idle;
logic [63:0] txd;
logic [7:0] txc;
logic cap_valid;
logic [15:0] cap_tag;
cap_t cap_value;
logic link_seen;
logic [MacCntCodes-1:0][CntAddW-1:0] cnt_add;

bf_mac_port dut (
    .clk           (clk),
    .rst           (rst),
    .rx_clk        (rx_clk),
    .rx_rst        (rx_rst),
    .rxd           (rxd),
    .rxc           (rxc),
    .tx_clk        (tx_clk),
    .tx_rst        (tx_rst),
    .txd           (txd),
    .txc           (txc),
    .tick_gray     (tick_gray),
    .max_frame_len (max_len),
    .rx_enable     (1'b1),
    .tx_enable     (tx_enable),
    .preempt_enable(preempt_enable),
    .verify_enable (verify_enable),
    .add_frag_size (add_frag_size),
    .verify_time   (verify_time),
    .hold          (hold),
    .held_rest     (held_rest),
    .preempt_active(preempt_active),
    .verify_status (verify_status),
    .verify_changed(verify_changed),
    .rx_valid      (rx_valid),
    .rx_sop        (rx_sop),
    .rx_eop        (rx_eop),
    .rx_data       (rx_data),
    .rx_nbytes     (rx_nbytes),
    .rx_status     (rx_status),
    .rx_cap        (rx_cap),
    .rx_active     (rx_active),
    .tx_valid      (tx_valid),
    .tx_ready      (tx_ready),
    .tx_sop        (tx_sop),
    .tx_eop        (tx_eop),
    .tx_data       (tx_data),
    .tx_nbytes     (tx_nbytes),
    .tx_stomp      (tx_stomp),
    .tx_ct         (tx_ct),
    .tx_ts_request (tx_ts_request),
    .tx_ts_tag     (tx_ts_tag),
    .tx_busy       (tx_busy),
    .tx_active     (tx_active),
    .tx_idle       (tx_idle),
    .cap_valid     (cap_valid),
    .cap_ready     (1'b1),
    .cap_tag       (cap_tag),
    .cap_value     (cap_value),
    .link_seen     (link_seen),
    .cnt_add       (cnt_add)
);
