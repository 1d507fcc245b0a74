// Shared widths, field layouts and codes
package bf_pkg;

  // Widths are fixed at full size. Depths are parameters of bf_bridge, so a
  // reduced build keeps every field and leaves upper index bits at zero.

  // Ports, contexts and classes
  localparam int NumPorts = 8;
  localparam int PortW = 3;
  localparam int NumClasses = 8;
  localparam int ClassW = 3;
  localparam int NumCtx = 17;
  localparam int CtxW = 5;
  localparam int HostCtx = 16;
  localparam int NumDest = 9;
  localparam int HostDest = 8;
  localparam int NumEgCtx = 17;

  // Buffer
  localparam int CellBytes = 64;
  localparam int CellBits = 512;
  localparam int CellsMax = 32768;
  localparam int CellW = 15;
  localparam int CellCountW = 6;
  localparam int MaxFrameCells = 32;
  localparam int WheelSlots = 10;
  localparam int HostSlot = 8;
  localparam int SpareSlot = 9;
  localparam int QueueEntriesMax = 4096;
  localparam int RefCountW = 4;

  // Frame lengths count bytes from destination MAC to the end of payload,
  // without FCS, because the FCS never enters the buffer.
  localparam int LenW = 11;
  localparam int MaxFrameLenReset = 1522;
  localparam int MaxFrameLenLimit = 2000;
  localparam int MinFrameLen = 64;

  // Tables
  localparam int StreamsMax = 1024;
  localparam int StreamW = 10;
  localparam int StreamIdWayDepth = 2048;
  localparam int StreamIdWayW = 11;
  localparam int StreamIdStash = 8;
  localparam int MacBuckets = 2048;
  localparam int MacWays = 4;
  localparam int VlansMax = 4096;
  localparam int VidW = 12;
  localparam int FidW = 12;
  localparam int McastSets = 1024;
  localparam int McastW = 10;
  localparam int GateListEntries = 256;
  // Gate horizon of the guard band in ns, saturated
  localparam int GateHorizonW = 20;

  // Time
  localparam int TickW = 32;
  localparam int PhcNsW = 64;
  localparam int PhcFracW = 32;
  localparam int SeqW = 16;

  // Registers and management
  localparam int RegAddrW = 20;
  localparam int RegDataW = 32;
  localparam int MgmtDataW = 384;
  localparam int MgmtIndexW = 16;

  typedef logic [PortW-1:0] port_t;
  typedef logic [CtxW-1:0] ctx_t;
  typedef logic [ClassW-1:0] class_t;
  typedef logic [NumDest-1:0] dest_t;
  typedef logic [CellW-1:0] cell_t;
  typedef logic [LenW-1:0] len_t;
  typedef logic [StreamW-1:0] stream_t;
  typedef logic [TickW-1:0] tick_t;
  typedef logic [VidW-1:0] vid_t;
  typedef logic [SeqW-1:0] seq_t;
  typedef logic [47:0] mac_addr_t;

  // Context numbering: port p express is 2p, preemptable is 2p+1, host is 16
  function automatic ctx_t ctx_of(port_t port, logic preemptable);
    return ctx_t'({port, preemptable});
  endfunction

  // Receive stream, MAC to core (one per receive context)

  typedef struct packed {
    logic fcs_bad;
    logic xgmii_error;
    logic oversize;
    logic runt;
    logic truncated;
  } rx_status_t;

  function automatic logic rx_good(rx_status_t status);
    return !(status.fcs_bad || status.xgmii_error || status.oversize || status.runt ||
             status.truncated);
  endfunction

  // Capture: the local tick sampled at the start character, with a quarter
  // tick fraction (0.8 ns). A start in lane 4 is flagged, not added to the
  // tick, so the mapping adds 3.2 ns to the PHC of the edge itself.
  localparam int CapFracW = 2;
  typedef struct packed {
    tick_t tick;
    logic [CapFracW-1:0] frac;
    logic lane4;
  } cap_t;

  // Host header, first beat of a host frame on AXI4-Stream
  typedef struct packed {
    logic direct;
    logic [NumPorts-1:0] ports;
    class_t tclass;
    logic ts_request;
    logic [15:0] ts_tag;
  } host_meta_t;

  // Header record and pipeline beat

  typedef enum logic [1:0] {
    IP_NONE = 2'd0,
    IP_V4   = 2'd1,
    IP_V6   = 2'd2
  } ip_kind_e;

  typedef struct packed {
    ctx_t ctx;
    cell_t head;
    logic at_eof;
    logic len_valid;
    len_t len;
    logic good;
    logic ct_candidate;
    cap_t cap;
    host_meta_t host;
    mac_addr_t dmac;
    mac_addr_t smac;
    logic [1:0] tag_count;
    logic vlan_valid;
    vid_t vid;
    logic [2:0] pcp;
    logic dei;
    logic rtag_valid;
    seq_t rtag_seq;
    logic [15:0] ethertype;
    logic [5:0] l2_len;
    ip_kind_e ip_kind;
    logic [127:0] ip_src;
    logic [127:0] ip_dst;
    logic [7:0] ip_proto;
    logic l4_valid;
    logic [15:0] l4_src;
    logic [15:0] l4_dst;
  } hdr_t;

  typedef enum logic [4:0] {
    TBL_NONE        = 5'd0,
    TBL_SID_MAC     = 5'd1,
    TBL_SID_IP      = 5'd2,
    TBL_SID_STASH   = 5'd3,
    TBL_VLAN        = 5'd4,
    TBL_MAC         = 5'd5,
    TBL_STATIC      = 5'd6,
    TBL_MCAST       = 5'd7,
    TBL_FILTER      = 5'd8,
    TBL_METER       = 5'd9,
    TBL_FRER_GEN    = 5'd10,
    TBL_FRER_REC    = 5'd11,
    TBL_ATS         = 5'd12,
    TBL_LEARN       = 5'd13,
    TBL_AGE         = 5'd14,
    TBL_FRER_TIMER  = 5'd15,
    TBL_GATE_LIST   = 5'd16,
    TBL_SGATE_LIST  = 5'd17
  } table_e;

  typedef enum logic [1:0] {
    MGMT_READ  = 2'd0,
    MGMT_WRITE = 2'd1,
    MGMT_SCAN  = 2'd2,
    MGMT_LEARN = 2'd3
  } mgmt_op_e;

  typedef struct packed {
    table_e table_id;
    mgmt_op_e op;
    logic [MgmtIndexW-1:0] index;
    logic [MgmtDataW-1:0] data;
    logic done;
    logic error;
  } mgmt_t;

  typedef enum logic [3:0] {
    DROP_NONE        = 4'd0,
    DROP_BAD_FRAME   = 4'd1,
    DROP_VLAN        = 4'd2,
    DROP_NO_DEST     = 4'd3,
    DROP_FILTER      = 4'd4,
    DROP_GATE        = 4'd5,
    DROP_METER       = 4'd6,
    DROP_SDU         = 4'd7,
    DROP_FRER_DUP    = 4'd8,
    DROP_ATS         = 4'd9,
    DROP_INIT        = 4'd10,
    DROP_ADMISSION   = 4'd11
  } drop_e;

  typedef enum logic [1:0] {
    RTAG_KEEP   = 2'd0,
    RTAG_INSERT = 2'd1,
    RTAG_STRIP  = 2'd2
  } rtag_op_e;

  // Frame part of a beat after stream identification. IP addresses and
  // ports are not carried past the identification stage.
  typedef struct packed {
    ctx_t ctx;
    cell_t head;
    logic at_eof;
    logic len_valid;
    len_t len;
    logic good;
    logic ct_candidate;
    cap_t cap;
    logic [PhcNsW-1:0] rx_ts;
    host_meta_t host;
    mac_addr_t dmac;
    mac_addr_t smac;
    logic [1:0] tag_count;
    logic vlan_valid;
    vid_t vid;
    logic [2:0] pcp;
    logic dei;
    logic rtag_valid;
    seq_t rtag_seq;
    logic [5:0] l2_len;
    logic sid_valid;
    stream_t sid;
    // lookup
    logic [FidW-1:0] fid;
    dest_t dest;
    logic [NumPorts-1:0] untag;
    logic learn;
    // policing
    logic [2:0] prio;
    len_t max_sdu;
    logic sdu_check;
    logic yellow;
    logic ipv_valid;
    logic [2:0] ipv;
    logic ats_valid;
    stream_t ats;
    // replication
    rtag_op_e rtag_op;
    seq_t seq;
    // queuing
    tick_t elig;
    logic [NumPorts*ClassW-1:0] tclass;
    drop_e drop;
  } frame_t;

  typedef struct packed {
    logic mgmt_valid;
    mgmt_t mgmt;
    frame_t frame;
  } beat_t;

  // Descriptor, buffer stage to queue manager

  typedef struct packed {
    cell_t head;
    ctx_t ctx;
    logic len_valid;
    len_t len;
    logic [CellCountW-1:0] cells;
    logic writer_ref;
    dest_t dest;
    logic [NumDest-1:0] ct;
    logic [NumPorts*ClassW-1:0] tclass;
    logic [2:0] prio;
    vid_t vid;
    logic [NumPorts-1:0] untag;
    logic vlan_valid;
    logic [2:0] pcp;
    logic yellow;
    logic [5:0] l2_len;
    rtag_op_e rtag_op;
    seq_t seq;
    tick_t elig;
    logic ts_request;
    logic [15:0] ts_tag;
    logic [PhcNsW-1:0] rx_ts;
    logic sid_valid;
    stream_t sid;
    drop_e reason;
  } desc_t;

  // Queue entry as the scheduler and the egress reader see it
  typedef struct packed {
    cell_t head;
    ctx_t ctx;
    logic len_valid;
    len_t len;
    logic ct;
    tick_t elig;
    logic [2:0] prio;
    vid_t vid;
    logic untag;
    logic vlan_valid;
    logic [2:0] pcp;
    logic yellow;
    logic [5:0] l2_len;
    rtag_op_e rtag_op;
    seq_t seq;
    logic ts_request;
    logic [15:0] ts_tag;
  } entry_t;

  // Host-bound entry carries the record header fields as well
  typedef struct packed {
    entry_t entry;
    logic [PhcNsW-1:0] rx_ts;
    logic sid_valid;
    stream_t sid;
    drop_e reason;
  } host_entry_t;

  // End of frame from a receive context (writer release)
  typedef struct packed {
    ctx_t ctx;
    cell_t head;
    logic good;
    len_t len;
    logic [CellCountW-1:0] cells;
  } eof_t;

  // Reference count update
  typedef enum logic [1:0] {
    REF_SET       = 2'd0,
    REF_DECREMENT = 2'd1
  } ref_op_e;

  typedef struct packed {
    ref_op_e op;
    cell_t head;
    logic [RefCountW-1:0] value;
  } ref_update_t;

  // Egress word stream, buffer reader to edit and edit to MAC

  typedef struct packed {
    logic [2:0] prio;
    vid_t vid;
    logic untag;
    logic vlan_valid;
    logic [2:0] pcp;
    logic yellow;
    logic [5:0] l2_len;
    rtag_op_e rtag_op;
    seq_t seq;
    logic ct;
    logic ts_request;
    logic [15:0] ts_tag;
  } eg_meta_t;

  typedef struct packed {
    logic [PhcNsW-1:0] rx_ts;
    ctx_t ctx;
    logic sid_valid;
    stream_t sid;
    drop_e reason;
    len_t len;
  } host_rec_t;

  // Transmit timestamp capture, MAC transmit side to bf_time
  typedef struct packed {
    port_t port;
    logic [15:0] tag;
    cap_t cap;
  } txcap_t;

  typedef struct packed {
    port_t port;
    logic [15:0] tag;
    logic [PhcNsW-1:0] ts;
  } txts_t;

  // Register windows, byte address bits 19:16

  typedef enum logic [3:0] {
    WIN_CSR   = 4'h0,
    WIN_MAC   = 4'h1,
    WIN_TIME  = 4'h2,
    WIN_PARSE = 4'h3,
    WIN_FDB   = 4'h4,
    WIN_PSFP  = 4'h5,
    WIN_FRER  = 4'h6,
    WIN_BUF   = 4'h7,
    WIN_QM    = 4'h8,
    WIN_SCHED = 4'h9,
    WIN_EDIT  = 4'hA,
    WIN_COUNT = 4'hC
  } reg_window_e;

  // Per-port state from bf_mac to the core units
  typedef struct packed {
    logic rx_active;
    logic tx_active;
    logic preempt_active;
    logic held_rest;
    logic [1:0] tx_idle;
  } port_state_t;

  // Per-port configuration from bf_csr, used by several units
  typedef struct packed {
    logic rx_enable;
    logic tx_enable;
    logic ct_enable;
    logic [LenW:0] max_frame_len;
    logic preempt_enable;
    logic verify_enable;
    logic [1:0] add_frag_size;
    logic [NumClasses-1:0] express_class;
    logic sid_ip_enable;
    logic sid_smac_enable;
    logic sid_null_enable;
    vid_t pvid;
    logic [2:0] default_pcp;
  } port_cfg_t;

  // Bridge-wide configuration from bf_csr
  typedef struct packed {
    logic [15:0] rtag_ethertype;
    vid_t host_pvid;
    logic init_done;
  } global_cfg_t;

  // Counter events. Codes below 32 are per port (index is the port, or 8
  // for the host), codes from 32 up are per stream (index is the handle).
  typedef enum logic [5:0] {
    CNT_RX_FRAMES       = 6'd0,
    CNT_RX_BYTES        = 6'd1,
    CNT_RX_FCS_ERROR    = 6'd2,
    CNT_RX_XGMII_ERROR  = 6'd3,
    CNT_RX_OVERSIZE     = 6'd4,
    CNT_RX_RUNT         = 6'd5,
    CNT_RX_TRUNCATED    = 6'd6,
    CNT_TX_FRAMES       = 6'd7,
    CNT_TX_BYTES        = 6'd8,
    CNT_TX_UNDERRUN     = 6'd9,
    CNT_TX_STOMPED      = 6'd10,
    CNT_DROP_VLAN       = 6'd11,
    CNT_DROP_NO_DEST    = 6'd12,
    CNT_DROP_ADMISSION  = 6'd13,
    CNT_DROP_TX_RESET   = 6'd14,
    CNT_DROP_BAD_FRAME  = 6'd15,
    CNT_LEARN_DROP      = 6'd16,
    CNT_DROP_INIT       = 6'd17,
    CNT_DROP_NO_CELL    = 6'd18,
    CNT_TX_FRAGMENTS    = 6'd19,
    CNT_RX_FRAGMENTS    = 6'd20,
    CNT_RX_ASSEMBLY_ERR = 6'd21,
    CNT_HOST_DROP       = 6'd22,
    CNT_RX_SMD_ERROR    = 6'd23,
    CNT_RX_ASSEMBLY_OK  = 6'd24,
    CNT_TX_HOLD         = 6'd25,
    CNT_EDIT_TAG_INSERT = 6'd26,
    CNT_EDIT_TAG_STRIP  = 6'd27,
    CNT_EDIT_RTAG_INSERT = 6'd28,
    CNT_EDIT_RTAG_STRIP = 6'd29,
    CNT_EDIT_TAG_REWRITE = 6'd30,
    CNT_STREAM_MATCH    = 6'd32,
    CNT_STREAM_PASS     = 6'd33,
    CNT_STREAM_GATE     = 6'd34,
    CNT_STREAM_METER    = 6'd35,
    CNT_STREAM_SDU      = 6'd36,
    CNT_STREAM_FILTER   = 6'd37,
    CNT_FRER_PASSED     = 6'd38,
    CNT_FRER_DISCARDED  = 6'd39,
    CNT_FRER_OUT_OF_ORDER = 6'd40,
    CNT_FRER_ROGUE      = 6'd41,
    CNT_FRER_LOST       = 6'd42,
    CNT_FRER_RESETS     = 6'd43,
    CNT_ATS_DISCARD     = 6'd44,
    CNT_STREAM_YELLOW   = 6'd45,
    CNT_FRER_TAGLESS    = 6'd46,
    CNT_FRER_LATENT_RESET = 6'd47,
    CNT_DROP_CLASS0     = 6'd48
  } cnt_e;

  // Gate control list entry operations
  typedef enum logic [1:0] {
    GATE_OP_SET     = 2'd0,
    GATE_OP_HOLD    = 2'd1,
    GATE_OP_RELEASE = 2'd2
  } gate_op_e;

  // Counter sources, one bf_cnt_if each into bf_csr
  localparam int NumCntSrc = 10;
  localparam int CntSrcMac = 0;
  localparam int CntSrcParse = 1;
  localparam int CntSrcFdb = 2;
  localparam int CntSrcPsfp = 3;
  localparam int CntSrcFrer = 4;
  localparam int CntSrcBuf = 5;
  localparam int CntSrcQm = 6;
  localparam int CntSrcSched = 7;
  localparam int CntSrcEdit = 8;
  localparam int CntSrcColor = 9;
  // Register windows forwarded by bf_csr, index is window number minus one
  localparam int NumRegWin = 10;

  // Receive capture to PHC mapping latency in core cycles
  localparam int TsMapLatency = 4;

endpackage
