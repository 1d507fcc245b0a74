// Verify handshake of the merge sublayer, in the XGMII transmit clock domain.
// With verification enabled we send a verify mPacket, wait up to the verify
// time for a respond, and try at most three times. Preemption is active once
// a respond has arrived, or at once when verification is disabled. Every
// verify from the partner is answered with a respond.
module bf_mac_verify
  import bf_mac_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst,
    input  logic                   preempt_enable,
    input  logic                   verify_enable,
    input  logic [VerifyTimeW-1:0] verify_time,
    input  logic                   link_up,
    input  logic                   verify_seen,
    input  logic                   respond_seen,
    input  logic                   verify_sent,
    input  logic                   respond_sent,
    output logic                   send_verify,
    output logic                   send_respond,
    output logic                   preempt_active,
    output logic [            1:0] status
);

  localparam int Attempts = 3;
  localparam int PrescaleW = 6;

  typedef enum logic [2:0] {
    VerifyOff,
    VerifySend,
    VerifyWait,
    VerifyDone,
    VerifyFailed
  } verify_state_e;

  verify_state_e                   state;
  logic          [            1:0] attempts;
  logic          [  PrescaleW-1:0] prescale;
  logic          [VerifyTimeW-1:0] timer;

  assign send_verify = (state == VerifySend) && link_up;
  assign preempt_active = preempt_enable && (!verify_enable || state == VerifyDone);

  // Status as in the port status register
  always_comb begin
    case (state)
      VerifySend, VerifyWait: status = 2'd1;
      VerifyDone: status = 2'd2;
      VerifyFailed: status = 2'd3;
      default: status = 2'd0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      state        <= VerifyOff;
      attempts     <= '0;
      prescale     <= '0;
      timer        <= '0;
      send_respond <= 1'b0;
    end else begin
      if (verify_seen) begin
        send_respond <= 1'b1;
      end else if (respond_sent) begin
        send_respond <= 1'b0;
      end

      prescale <= prescale + 1'b1;

      if (!preempt_enable || !verify_enable) begin
        state    <= VerifyOff;
        attempts <= '0;
      end else if (!link_up) begin
        // A receive reset or link fault starts verification over, and the
        // first verify waits for the link
        state    <= VerifySend;
        attempts <= '0;
      end else begin
        case (state)
          VerifyOff: begin
            state <= VerifySend;
          end
          VerifySend: begin
            if (verify_sent) begin
              state    <= VerifyWait;
              attempts <= attempts + 1'b1;
              prescale <= '0;
              timer    <= verify_time;
            end
          end
          VerifyWait: begin
            if (respond_seen) begin
              state <= VerifyDone;
            end else if (timer == '0) begin
              state <= (attempts == 2'(Attempts)) ? VerifyFailed : VerifySend;
            end else if (prescale == '1) begin
              timer <= timer - 1'b1;
            end
          end
          default: ;
        endcase
      end
    end
  end

endmodule
