// Register map and counter layout of the bf_csr window
package bf_csr_pkg;
  import bf_pkg::*;

  // Identification
  localparam logic [31:0] CsrIdValue = 32'h4246_5453;
  localparam logic [31:0] CsrVersionValue = 32'h0001_0000;

  // Global registers, window 0
  localparam logic [15:0] RegId = 16'h0000;
  localparam logic [15:0] RegVersion = 16'h0004;
  localparam logic [15:0] RegScratch = 16'h0008;
  localparam logic [15:0] RegRtagEthertype = 16'h000C;
  localparam logic [15:0] RegInitStatus = 16'h0010;
  localparam logic [15:0] RegHostPvid = 16'h0014;
  localparam logic [15:0] RegIrqStatus = 16'h0020;
  localparam logic [15:0] RegIrqMask = 16'h0024;
  localparam logic [15:0] RegTableData = 16'h0100;
  localparam logic [15:0] RegTableCmd = 16'h0140;
  localparam logic [15:0] RegTableStatus = 16'h0144;
  localparam logic [15:0] RegPortBase = 16'h1000;

  // Per-port block
  localparam logic [4:0] PortCtrl = 5'h00;
  localparam logic [4:0] PortMaxFrame = 5'h04;
  localparam logic [4:0] PortExpress = 5'h08;
  localparam logic [4:0] PortVlan = 5'h0C;

  localparam int TableDataWords = MgmtDataW / 32;
  localparam int IrqBits = 9;
  localparam logic [15:0] RtagEthertypeReset = 16'hF1C1;

  // Counter banks: wire and forwarding banks per port index, one bank per
  // per-stream code
  localparam int CntPortIndices = 9;
  localparam int CntWireEntries = 32;
  localparam int CntFwdEntries = 64;
  localparam int CntStreamFirst = 32;
  localparam int CntStreamCodes = 16;
  localparam int CntClassFirst = 48;
  localparam int CntClassCodes = 8;
  localparam int CntFwdLane = CntPortIndices;
  localparam int CntStreamLane = 2 * CntPortIndices;
  localparam int CntLanes = CntStreamLane + CntStreamCodes;
  localparam int CntLaneW = $clog2(CntLanes);
  localparam int CntAddrW = StreamW;
  localparam int CntQueueDepth = 16;
  localparam int CntHostWaitLimit = 64;
  localparam int CntAmountW = 24;

  // Merge registers of a forwarding bank, one per code that a unit owns
  localparam int CntMergeSlots = 22;
  localparam int CntMergeW = CntAmountW;
  localparam int CntSlotW = $clog2(CntMergeSlots);
  localparam logic [CntMergeSlots-1:0][5:0] CntMergeCode = {
    6'd55, 6'd54, 6'd53, 6'd52, 6'd51, 6'd50, 6'd49, 6'd48,
    6'd30, 6'd29, 6'd28, 6'd27, 6'd26,
    6'd18, 6'd17, 6'd16, 6'd15, 6'd14, 6'd13, 6'd12, 6'd11,
    6'd6
  };

  // Codes that only bf_mac reports
  function automatic logic cnt_is_wire(logic [5:0] code);
    return (code <= 6'd5) || (code >= 6'd7 && code <= 6'd10) ||
        (code >= 6'd19 && code <= 6'd21) || (code >= 6'd23 && code <= 6'd25);
  endfunction

  function automatic logic cnt_is_port(logic [5:0] code);
    return !code[5] || (code >= 6'(CntClassFirst) && code < 6'(CntClassFirst + CntClassCodes));
  endfunction

  function automatic logic [5:0] cnt_fwd_entry(logic [5:0] code);
    return code[5] ? {3'b100, code[2:0]} : code;
  endfunction

  // Owners of the merged codes, by the source numbering of bf_bridge
  function automatic logic cnt_owns(int source, logic [5:0] code);
    case (code)
      6'd6, 6'd14: return source == CntSrcMac || source == CntSrcBuf;
      6'd11, 6'd12, 6'd16: return source == CntSrcFdb;
      6'd13: return source == CntSrcQm;
      6'd15, 6'd18: return source == CntSrcBuf;
      6'd17: return source == CntSrcParse || source == CntSrcFdb;
      6'd26, 6'd27, 6'd28, 6'd29, 6'd30: return source == CntSrcEdit;
      default: return source == CntSrcQm && code >= 6'(CntClassFirst) &&
          code < 6'(CntClassFirst + CntClassCodes);
    endcase
  endfunction

  typedef enum logic [1:0] {
    CNT_OP_ADD   = 2'd0,
    CNT_OP_READ  = 2'd1,
    CNT_OP_CLEAR = 2'd2
  } cnt_op_e;

  typedef struct packed {
    logic [5:0] counter;
    logic [StreamW-1:0] index;
    logic [15:0] amount;
  } cnt_event_t;

endpackage
