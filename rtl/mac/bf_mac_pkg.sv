// Internal words of the MAC clock crossings
package bf_mac_pkg;
  import bf_pkg::*;

  // XGMII control characters
  localparam logic [7:0] XgmiiIdle = 8'h07;
  localparam logic [7:0] XgmiiStart = 8'hFB;
  localparam logic [7:0] XgmiiTerminate = 8'hFD;
  localparam logic [7:0] XgmiiError = 8'hFE;
  localparam logic [7:0] PreambleByte = 8'h55;
  localparam logic [7:0] SfdByte = 8'hD5;

  // CRC register after a frame and its correct FCS
  localparam logic [31:0] CrcResidue = 32'hDEBB_20E3;

  // Merge sublayer codes. The mCRC inverts the last two FCS bytes on the
  // wire (x15 to x0 of the CRC), which is the upper half in our byte order,
  // and leaves the CRC register at its own residue.
  localparam logic [7:0] SmdVerify = 8'h07;
  localparam logic [7:0] SmdRespond = 8'h19;
  localparam logic [7:0] SmdExpress = 8'hD5;
  localparam logic [3:0][7:0] SmdStart = {8'hB3, 8'h7F, 8'h4C, 8'hE6};
  localparam logic [3:0][7:0] SmdCont = {8'h2A, 8'h9E, 8'h52, 8'h61};
  localparam logic [3:0][7:0] FragCountCode = {8'hB3, 8'h7F, 8'h4C, 8'hE6};
  localparam logic [31:0] McrcMask = 32'hFFFF_0000;
  localparam logic [31:0] McrcResidue = 32'h609D_321C;
  localparam int VerifyWords = 8;
  localparam int VerifyTimeW = 20;
  // 10 ms in units of 64 transmit cycles (409.6 ns)
  localparam logic [VerifyTimeW-1:0] VerifyTimeReset = VerifyTimeW'(24414);

  localparam int FcsBytes = 4;
  localparam int FrameCountW = LenW + 1;

  // Counter codes kept by the MAC, indexed by cnt_e value
  localparam int MacCntCodes = 26;
  localparam int MacCntIndexes = NumPorts + 1;
  localparam int CntAddW = 12;

  // Reassembly results carried with the preemptable receive words. A word
  // with discarded set closes a frame that reassembly has already counted.
  typedef struct packed {
    logic fragment;
    logic assembly_ok;
    logic assembly_error;
    logic smd_error;
    logic discarded;
  } merge_event_t;

  // Receive word, receive clock domain to core. A word with event_only set
  // carries no bytes and reports a frame that never reached the core, or
  // only reassembly results.
  typedef struct packed {
    merge_event_t merge;
    logic event_only;
    logic sop;
    logic eop;
    logic [3:0] nbytes;
    rx_status_t status;
    cap_t cap;
    logic [63:0] data;
  } rx_word_t;

  // Transmit word, core to transmit clock domain
  typedef struct packed {
    logic sop;
    logic eop;
    logic [3:0] nbytes;
    logic stomp;
    logic ct;
    logic ts_request;
    logic [15:0] ts_tag;
    logic [63:0] data;
  } tx_word_t;

  // Transmit result, one per frame, transmit clock domain to core
  typedef struct packed {
    logic preemptable;
    logic fragment;
    logic sent;
    logic underrun;
    logic stomped;
    logic [FrameCountW-1:0] bytes;
    logic ts_valid;
    logic [15:0] ts_tag;
    cap_t cap;
  } tx_event_t;

endpackage
