// Register window of the MAC
module bf_mac_regs
  import bf_pkg::*;
  import bf_mac_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst,
    input  logic                        req,
    input  logic                        we,
    // The window bits are decoded by bf_csr
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [   RegAddrW-1:0]      addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [   RegDataW-1:0]      wdata,
    input  logic [            3:0]      wstrb,
    output logic                        ack,
    output logic [   RegDataW-1:0]      rdata,
    output logic                        err,
    input  logic [   NumPorts-1:0]      rx_active,
    input  logic [   NumPorts-1:0]      tx_active,
    input  logic [   NumPorts-1:0]      link_seen,
    input  logic                        host_rx_busy,
    input  logic                        host_tx_busy,
    input  logic [   NumPorts-1:0]      preempt_active,
    input  logic [   NumPorts-1:0][1:0] verify_status,
    input  logic [   NumPorts-1:0]      verify_changed,
    output logic [VerifyTimeW-1:0]      verify_time,
    output logic                        irq
);

  localparam logic [15:0] HostStatus = 16'h0800;
  localparam logic [15:0] VerifyTime = 16'h0804;
  localparam logic [15:0] PreemptEvent = 16'h0808;

  logic [15:0] offset;
  logic [PortW-1:0] port;
  logic port_hit;
  logic host_hit;
  logic time_hit;
  logic time_ok;
  logic event_hit;
  logic [NumPorts-1:0] events;
  logic [NumPorts-1:0] events_cleared;

  assign offset = addr[15:0];
  assign port = offset[8+:PortW];
  assign port_hit = (offset[15:11] == '0) && (offset[7:0] == '0);
  assign host_hit = offset == HostStatus;
  assign time_hit = offset == VerifyTime;
  assign event_hit = offset == PreemptEvent;
  assign time_ok = (wstrb == 4'hF) && (wdata[RegDataW-1:VerifyTimeW] == '0) &&
      (wdata[VerifyTimeW-1:0] != '0);

  // A request is answered in the next cycle. We ignore req while ack is
  // high, so a request held until its ack is served once.
  always_ff @(posedge clk) begin
    if (rst) begin
      ack         <= 1'b0;
      rdata       <= '0;
      err         <= 1'b0;
      verify_time <= VerifyTimeReset;
    end else begin
      ack   <= req && !ack;
      rdata <= '0;
      err   <= 1'b0;
      if (req && !ack) begin
        if (time_hit) begin
          if (!we) begin
            rdata <= RegDataW'(verify_time);
          end else if (time_ok) begin
            verify_time <= wdata[VerifyTimeW-1:0];
          end else begin
            err <= 1'b1;
          end
        end else if (event_hit) begin
          rdata <= RegDataW'(events);
        end else if (we || !(port_hit || host_hit)) begin
          err <= 1'b1;
        end else if (port_hit) begin
          rdata <= {
            26'd0,
            verify_status[port],
            preempt_active[port],
            link_seen[port],
            tx_active[port],
            rx_active[port]
          };
        end else begin
          rdata <= {30'd0, host_tx_busy, host_rx_busy};
        end
      end
    end
  end

  // Verify status events. A change in the cycle of a clear keeps its bit set.
  assign events_cleared = (req && !ack && we && event_hit && wstrb[0]) ? wdata[NumPorts-1:0] : '0;

  always_ff @(posedge clk) begin
    if (rst) begin
      events <= '0;
      irq    <= 1'b0;
    end else begin
      events <= (events & ~events_cleared) | verify_changed;
      irq    <= |((events & ~events_cleared) | verify_changed);
    end
  end

endmodule
