// ============================================================================
// nk_pkg.sv : shared types, widths and codes
// ============================================================================

package nk_pkg;

  // ==========================================================================
  // Ports and sizes
  // ==========================================================================

  localparam int NUM_NET_PORTS = 8;
  localparam int NUM_PORTS = 9;
  localparam int HOST_PORT = 8;
  localparam int PORT_W = 4;

  localparam int WORD_W = 256;
  localparam int WORD_BYTES = 32;
  localparam int CELL_BYTES = 64;
  localparam int WORDS_PER_CELL = 2;
  localparam int WORD_NB_W = 6;
  localparam int CELL_NB_W = 7;

  // Stored frames exclude the FCS: 60 to 9,212 bytes, 1 to 144 cells
  localparam int MIN_FRAME_BYTES = 64;
  localparam int MAX_FRAME_BYTES = 9216;
  localparam int FCS_BYTES = 4;
  localparam int MAX_STORED_BYTES = MAX_FRAME_BYTES - FCS_BYTES;
  localparam int MAX_FRAME_CELLS = 144;
  localparam int LEN_W = 14;
  localparam int CELLS_W = 8;

  // Struct fields are sized for the largest build
  localparam int CELL_IDX_W = 14;
  localparam int VL_W = 12;
  localparam int VID_W = 12;
  localparam int PCP_W = 3;
  localparam int QUEUE_W = 3;
  localparam int NUM_CLASS_QUEUES = 8;
  localparam int REFCNT_W = 4;
  localparam int CELL_CNT_W = 15;

  localparam int DEFAULT_NUM_CELLS = 16384;
  localparam int DEFAULT_NUM_VLS = 4096;
  localparam int DEFAULT_BE_TABLE_SETS = 2048;
  localparam int DEFAULT_SCHED_DEPTH = 4096;
  localparam int BE_WAYS = 4;

  localparam logic [NUM_NET_PORTS-1:0] DEFAULT_PORT_GMII = 8'b1100_0000;

  // Host DMA master
  localparam int AXI_ID_W = 4;
  localparam int AXI_ADDR_W = 48;
  localparam int AXI_DATA_W = 128;

  // ==========================================================================
  // Time
  // ==========================================================================

  localparam int TIME_NS_W = 64;
  localparam int TIME_FRAC_W = 32;
  localparam int TS_FRAC_W = 16;
  localparam int TS_W = TIME_NS_W + TS_FRAC_W;
  localparam int INC_DEV_W = 24;

  typedef struct packed {
    logic [TIME_NS_W-1:0]   ns;
    logic [TIME_FRAC_W-1:0] frac;
  } nk_time_t;

  // Timestamps and the transparent clock are in units of 2^-16 ns
  typedef logic [TS_W-1:0] nk_ts_t;

  // ==========================================================================
  // Traffic classes and queues
  // ==========================================================================

  typedef enum logic [1:0] {
    CLASS_BE   = 2'd0,
    CLASS_RC   = 2'd1,
    CLASS_TT   = 2'd2,
    CLASS_SYNC = 2'd3
  } nk_class_e;

  // Quota classes: TT and sync frames share one quota
  typedef enum logic [1:0] {
    QCLASS_TT = 2'd0,
    QCLASS_RC = 2'd1,
    QCLASS_BE = 2'd2
  } nk_qclass_e;

  localparam int NUM_QCLASSES = 3;

  // Register-held queues of every port; TT queues are indexed by VL
  typedef enum logic [4:0] {
    QID_RC0  = 5'd0,
    QID_BE0  = 5'd8,
    QID_SYNC = 5'd16
  } nk_qid_base_e;

  localparam int NUM_REG_QUEUES = 17;
  localparam int REG_QUEUE_W = 5;

  // ==========================================================================
  // Frame words and cells
  // ==========================================================================

  typedef enum logic [1:0] {
    RXERR_FCS      = 2'd0,
    RXERR_LENGTH   = 2'd1,
    RXERR_CODE     = 2'd2,
    RXERR_OVERFLOW = 2'd3
  } nk_rx_err_e;

  // Byte 0 of the frame (first DA byte on the wire) is data[7:0]
  typedef struct packed {
    logic [WORD_W-1:0]    data;
    logic [WORD_NB_W-1:0] nbytes;
    logic                 sof;
    logic                 eof;
    logic                 err;
    nk_rx_err_e           err_code;
  } nk_word_t;

  // Receive timestamps of one frame, both referred to its SFD
  typedef struct packed {
    nk_ts_t ts;
    nk_ts_t ts_mono;
  } nk_rx_meta_t;

  typedef struct packed {
    logic [WORDS_PER_CELL-1:0][WORD_W-1:0] data;
    logic [CELL_NB_W-1:0]                  nbytes;
    logic                                  sof;
    logic                                  eof;
    logic                                  err;
  } nk_cell_t;

  // Verdict of a forwarded frame, held on every cell of the frame
  typedef struct packed {
    nk_class_e            cls;
    logic [NUM_PORTS-1:0] mask;
    logic [QUEUE_W-1:0]   queue;
    logic [VL_W-1:0]      vl;
    logic [PORT_W-1:0]    in_port;
    nk_ts_t               ts;
    logic [LEN_W-1:0]     len;
    logic [3:0]           tt_limit;
  } nk_frame_info_t;

  // ==========================================================================
  // Classification
  // ==========================================================================

  typedef struct packed {
    logic [PORT_W-1:0] port;
    logic [47:0]       da;
    logic [47:0]       sa;
    logic              has_tag;
    logic [PCP_W-1:0]  pcp;
    logic [VID_W-1:0]  vid;
    logic [15:0]       ethertype;
    logic              critical;
    logic [VL_W-1:0]   vl;
  } nk_lkup_req_t;

  typedef enum logic [2:0] {
    VERDICT_FORWARD   = 3'd0,
    VERDICT_VL_ERROR  = 3'd1,
    VERDICT_VLAN      = 3'd2,
    VERDICT_WINDOW    = 3'd3,
    VERDICT_POLICE    = 3'd4,
    VERDICT_NOT_READY = 3'd5
  } nk_verdict_e;

  // VL table entry, host words 0 to 7 in the order of the fields below
  typedef struct packed {
    logic [31:0]          reserved7;
    logic [31:0]          rc_jitter;
    logic [31:0]          rc_gap;
    logic [31:0]          win_width1;
    logic [31:0]          win_offset1;
    logic [31:0]          win_width0;
    logic [31:0]          win_offset0;
    logic                 reserved0;
    logic [3:0]           sync_types;
    logic [2:0]           sync_master;
    logic                 win_enable;
    logic [3:0]           tt_limit;
    logic [QUEUE_W-1:0]   rc_queue;
    logic [NUM_PORTS-1:0] mask;
    logic [3:0]           in_port;
    nk_class_e            cls;
    logic                 valid;
  } nk_vl_entry_t;

  typedef struct packed {
    logic [PORT_W-1:0]    port;
    nk_verdict_e          verdict;
    nk_class_e            cls;
    logic [NUM_PORTS-1:0] mask;
    logic [QUEUE_W-1:0]   queue;
    logic [VL_W-1:0]      vl;
    nk_vl_entry_t         entry;
  } nk_lkup_rsp_t;

  // Learning request, sent after the frame ended good
  typedef struct packed {
    logic [PORT_W-1:0] port;
    logic [47:0]       sa;
    logic [VID_W-1:0]  vid;
  } nk_learn_t;

  // ==========================================================================
  // Buffer, queues and egress
  // ==========================================================================

  typedef struct packed {
    logic [NUM_PORTS-1:0]  mask;
    nk_class_e             cls;
    logic [QUEUE_W-1:0]    queue;
    logic [VL_W-1:0]       vl;
    logic [CELL_IDX_W-1:0] head;
    logic [LEN_W-1:0]      len;
    logic [PORT_W-1:0]     in_port;
    logic [3:0]            tt_limit;
  } nk_enq_t;

  // Frame descriptor, indexed by head cell
  typedef struct packed {
    logic [LEN_W-1:0]      len;
    logic [CELL_IDX_W-1:0] tail;
    logic [CELLS_W-1:0]    cells;
    nk_class_e             cls;
    logic [VL_W-1:0]       vl;
    logic [PORT_W-1:0]     in_port;
    nk_ts_t                ts;
  } nk_desc_t;

  typedef struct packed {
    logic [CELL_IDX_W-1:0] cell_idx;
    logic                  first;
  } nk_rd_req_t;

  typedef struct packed {
    logic [WORD_W-1:0]     data;
    logic                  word_idx;
    logic                  dbl_err;
    logic [CELL_IDX_W-1:0] next;
    nk_desc_t              desc;
  } nk_rd_rsp_t;

  typedef struct packed {logic [CELL_IDX_W-1:0] head;} nk_release_t;

  // ==========================================================================
  // Register access between nk_csr and the units
  // ==========================================================================

  localparam int CSR_ADDR_W = 24;

  typedef struct packed {
    logic                  write;
    logic [CSR_ADDR_W-1:0] addr;
    logic [31:0]           wdata;
  } nk_csr_req_t;

  typedef struct packed {
    logic [31:0] rdata;
    logic        err;
  } nk_csr_rsp_t;

  // ==========================================================================
  // Register map (byte addresses)
  // ==========================================================================

  // Global block, held in nk_csr
  localparam logic [CSR_ADDR_W-1:0] REG_ID = 24'h00_0000;
  localparam logic [CSR_ADDR_W-1:0] REG_BUILD = 24'h00_0004;
  localparam logic [CSR_ADDR_W-1:0] REG_CTRL = 24'h00_0008;
  localparam logic [CSR_ADDR_W-1:0] REG_STATUS = 24'h00_000C;
  localparam logic [CSR_ADDR_W-1:0] REG_CT_MARKER = 24'h00_0010;
  localparam logic [CSR_ADDR_W-1:0] REG_IRQ_CAUSE = 24'h00_0014;
  localparam logic [CSR_ADDR_W-1:0] REG_IRQ_MASK = 24'h00_0018;
  localparam logic [CSR_ADDR_W-1:0] REG_LINK_STATUS = 24'h00_001C;
  localparam logic [CSR_ADDR_W-1:0] REG_FAULT_STATUS = 24'h00_0020;
  localparam logic [CSR_ADDR_W-1:0] REG_FAULT_POP = 24'h00_0024;
  localparam logic [CSR_ADDR_W-1:0] REG_FAULT_TIME_LO = 24'h00_0028;
  localparam logic [CSR_ADDR_W-1:0] REG_FAULT_TIME_HI = 24'h00_002C;
  localparam logic [CSR_ADDR_W-1:0] REG_FAULT_INFO = 24'h00_0030;
  localparam logic [CSR_ADDR_W-1:0] REG_ECC_CORRECTED = 24'h00_0034;
  localparam logic [CSR_ADDR_W-1:0] REG_ECC_DOUBLE = 24'h00_0038;
  localparam logic [CSR_ADDR_W-1:0] REG_STATS_CLEAR = 24'h00_003C;

  // Buffer quotas and occupancy, held in nk_csr
  localparam logic [CSR_ADDR_W-1:0] REG_QUOTA_TT = 24'h00_0100;
  localparam logic [CSR_ADDR_W-1:0] REG_QUOTA_RC = 24'h00_0104;
  localparam logic [CSR_ADDR_W-1:0] REG_QUOTA_BE = 24'h00_0108;
  localparam logic [CSR_ADDR_W-1:0] REG_QUOTA_STATUS = 24'h00_010C;
  localparam logic [CSR_ADDR_W-1:0] REG_FREE_CELLS = 24'h00_0110;
  localparam logic [CSR_ADDR_W-1:0] REG_USED_TT = 24'h00_0114;
  localparam logic [CSR_ADDR_W-1:0] REG_USED_RC = 24'h00_0118;
  localparam logic [CSR_ADDR_W-1:0] REG_USED_BE = 24'h00_011C;

  // Unit register blocks, each decoded by its unit
  localparam logic [CSR_ADDR_W-1:0] BLK_TIME = 24'h00_0200;
  localparam logic [CSR_ADDR_W-1:0] BLK_SYNC = 24'h00_0300;
  localparam logic [CSR_ADDR_W-1:0] BLK_LOOKUP = 24'h00_0400;
  localparam logic [CSR_ADDR_W-1:0] BLK_HOST = 24'h00_0500;
  localparam logic [CSR_ADDR_W-1:0] BLK_SCHED = 24'h00_0800;
  localparam int BLK_REGS_SIZE = 'h100;
  localparam int BLK_SCHED_SIZE = 'h800;

  // Per-port block: configuration at 0x00, statistics at 0x80
  localparam logic [CSR_ADDR_W-1:0] BLK_PORT = 24'h00_1000;
  localparam int PORT_STRIDE = 'h100;
  localparam int PORT_STATS_OFFSET = 'h80;

  localparam logic [7:0] PREG_CTRL = 8'h00;
  localparam logic [7:0] PREG_PCP_MAP = 8'h04;
  localparam logic [7:0] PREG_VLAN = 8'h08;
  localparam logic [7:0] PREG_BACKLOG_TT = 8'h0C;
  localparam logic [7:0] PREG_BACKLOG_RC = 8'h10;
  localparam logic [7:0] PREG_BACKLOG_BE = 8'h14;
  localparam logic [7:0] PREG_BE_STRICT = 8'h18;
  localparam logic [7:0] PREG_CABLE_DELAY = 8'h1C;
  localparam logic [7:0] PREG_BE_QUANTUM0 = 8'h20;

  // Table windows
  localparam logic [CSR_ADDR_W-1:0] TBL_VL = 24'h10_0000;
  localparam int TBL_VL_STRIDE = 32;
  localparam logic [CSR_ADDR_W-1:0] TBL_VLAN = 24'h12_0000;
  localparam logic [CSR_ADDR_W-1:0] TBL_BE = 24'h13_0000;
  localparam int TBL_BE_STRIDE = 16;
  localparam logic [CSR_ADDR_W-1:0] TBL_POLICE = 24'h15_0000;
  localparam logic [CSR_ADDR_W-1:0] TBL_VL_STATS = 24'h16_0000;
  localparam logic [CSR_ADDR_W-1:0] TBL_SCHED = 24'h20_0000;

  // ==========================================================================
  // Statistics
  // ==========================================================================

  // Each counter is counted by exactly one unit, so event vectors are ORed
  typedef enum logic [4:0] {
    CNT_RX_FRAMES      = 5'd0,
    CNT_RX_FCS_ERR     = 5'd1,
    CNT_RX_LEN_ERR     = 5'd2,
    CNT_RX_CODE_ERR    = 5'd3,
    CNT_RX_OVERFLOW    = 5'd4,
    CNT_DROP_VL        = 5'd5,
    CNT_DROP_VLAN      = 5'd6,
    CNT_DROP_WINDOW    = 5'd7,
    CNT_DROP_POLICE    = 5'd8,
    CNT_DROP_QUOTA     = 5'd9,
    CNT_DROP_NO_DEST   = 5'd10,
    CNT_DROP_BACKLOG   = 5'd11,
    CNT_DROP_LINK      = 5'd12,
    CNT_DROP_TT_STOP   = 5'd13,
    CNT_DROP_TT_LIMIT  = 5'd14,
    CNT_DROP_TT_LATE   = 5'd15,
    CNT_DROP_GUARD     = 5'd16,
    CNT_DROP_DRAIN     = 5'd17,
    CNT_TX_FRAMES      = 5'd18,
    CNT_TX_ECC_ABORT   = 5'd19,
    CNT_DROP_HOST_RING = 5'd20,
    CNT_DROP_NOT_READY = 5'd21,
    CNT_LOCAL_FAULT    = 5'd22,
    CNT_REMOTE_FAULT   = 5'd23
  } nk_cnt_e;

  localparam int NUM_CNT = 24;

  typedef logic [NUM_CNT-1:0] nk_cnt_ev_t;

  // Byte counts of good frames received and sent
  typedef struct packed {
    logic             valid;
    logic [LEN_W-1:0] len;
  } nk_len_ev_t;

  // ==========================================================================
  // Fault log
  // ==========================================================================

  typedef enum logic [7:0] {
    FAULT_NONE         = 8'h00,
    FAULT_VL_UNKNOWN   = 8'h01,
    FAULT_VL_PORT      = 8'h02,
    FAULT_VL_DA        = 8'h03,
    FAULT_TT_WINDOW    = 8'h04,
    FAULT_QUOTA_TT     = 8'h05,
    FAULT_QUOTA_RC     = 8'h06,
    FAULT_ECC_DOUBLE   = 8'h07,
    FAULT_TT_LONG      = 8'h08,
    FAULT_TT_STALE     = 8'h09,
    FAULT_TT_LIMIT     = 8'h0A,
    FAULT_SCHED_ORDER  = 8'h0B,
    FAULT_SYNC_PAYLOAD = 8'h0C,
    FAULT_AXI_ERROR    = 8'h0D,
    FAULT_QUOTA_CONFIG = 8'h0E,
    FAULT_SYNC_WINDOW  = 8'h0F,
    FAULT_HOST_LEN     = 8'h10,
    FAULT_CSR_TIMEOUT  = 8'h11
  } nk_fault_e;

  typedef struct packed {
    nk_fault_e         code;
    logic [PORT_W-1:0] port;
    logic [VL_W-1:0]   vl;
  } nk_fault_t;

  // Interrupt cause bits
  localparam int IRQ_FAULT = 0;
  localparam int IRQ_FAULT_OVF = 1;
  localparam int IRQ_LINK = 2;
  localparam int IRQ_ECC_DOUBLE = 3;
  localparam int IRQ_SYNC = 4;
  localparam int IRQ_HOST = 5;
  localparam int IRQ_SCHED = 6;
  localparam int NUM_IRQ = 7;

  // ==========================================================================
  // Configuration held in nk_csr
  // ==========================================================================

  typedef struct packed {
    logic [NUM_CLASS_QUEUES-1:0][15:0]        be_quantum;
    logic [NUM_CLASS_QUEUES-1:0]              be_strict;
    logic [NUM_QCLASSES-1:0][CELL_CNT_W-1:0]  backlog;
    logic [NUM_CLASS_QUEUES-1:0][QUEUE_W-1:0] pcp_map;
    logic [PCP_W-1:0]                         default_pcp;
    logic [VID_W-1:0]                         pvid;
    logic [15:0]                              cable_delay;
    logic                                     enable;
  } nk_port_cfg_t;

  typedef struct packed {
    logic [31:0]                             ct_marker;
    logic                                    free_run;
    logic [NUM_QCLASSES-1:0][CELL_CNT_W-1:0] quota;
    nk_port_cfg_t [NUM_PORTS-1:0]            port;
  } nk_cfg_t;

  // ==========================================================================
  // Register and fault sources
  // ==========================================================================

  typedef enum logic [2:0] {
    UNIT_TIME    = 3'd0,
    UNIT_SYNC    = 3'd1,
    UNIT_LOOKUP  = 3'd2,
    UNIT_INGRESS = 3'd3,
    UNIT_HOST    = 3'd4,
    UNIT_SCHED   = 3'd5
  } nk_unit_e;

  localparam int NUM_UNITS = 6;

  // Fault sources: ingress, buffer, the nine egress ports, sched, sync, host
  localparam int FSRC_INGRESS = 0;
  localparam int FSRC_BUFFER = 1;
  localparam int FSRC_EGRESS0 = 2;
  localparam int FSRC_SCHED = 11;
  localparam int FSRC_SYNC = 12;
  localparam int FSRC_HOST = 13;
  localparam int NUM_FSRC = 14;

  // ==========================================================================
  // Commands from nk_sync to nk_time
  // ==========================================================================

  typedef struct packed {
    logic                 rate_valid;
    logic signed [31:0]   rate;
    logic                 offset_valid;
    logic signed [47:0]   offset;
    logic                 step_valid;
    logic [TIME_NS_W-1:0] step_ns;
  } nk_time_cmd_t;

  // ==========================================================================
  // Schedules
  // ==========================================================================

  // TT lead time, least lead of a window taken after a forward step, least
  // lead at which a TT head is examined, and swap look-ahead
  localparam int L_TT_NS = 1000;
  localparam int L_STEP_NS = 400;
  localparam int L_STAGE_NS = 100;
  localparam int T_LOOKAHEAD_NS = 1000;

  // Worst delay from an untimed choice to its first word on the pins. The
  // first two cells can each wait behind the eight other ports and the
  // port's own timed fetch in the buffer read arbiter.
  localparam int D_START_XGMII_NS = 190;
  localparam int D_START_GMII_NS = 200;

  // One schedule window in absolute local time
  typedef struct packed {
    logic [TIME_NS_W-1:0] start;
    logic [31:0]          cycle_len;
    logic [31:0]          len;
    logic [VL_W-1:0]      vl;
    logic                 sync;
  } nk_win_t;

  // Current and previous cycle of one port, for the acceptance windows
  typedef struct packed {
    logic                 running;
    logic [TIME_NS_W-1:0] cur_start;
    logic                 cur_bank;
    logic                 prev_valid;
    logic [TIME_NS_W-1:0] prev_start;
    logic                 prev_bank;
  } nk_sched_cyc_t;

  // ==========================================================================
  // Synchronization frames
  // ==========================================================================

  localparam logic [15:0] SYNC_ETHERTYPE = 16'h88B5;

  typedef enum logic [7:0] {
    SYNC_TYPE_IN = 8'd1,
    SYNC_TYPE_CS = 8'd2,
    SYNC_TYPE_CA = 8'd3,
    SYNC_TYPE_CP = 8'd4
  } nk_sync_type_e;

  // Payload byte offsets, all in the first word
  localparam int SYNC_OFF_TYPE = 14;
  localparam int SYNC_OFF_MASTER = 15;
  localparam int SYNC_OFF_CYCLE = 16;
  localparam int SYNC_OFF_MEMBER = 18;
  localparam int SYNC_OFF_TC = 20;

  // A received sync frame that passed its VL checks and ended good
  typedef struct packed {
    logic [PORT_W-1:0] port;
    logic [VL_W-1:0]   vl;
    nk_sync_type_e     ftype;
    logic [2:0]        master;
    logic [15:0]       cycle;
    logic [7:0]        membership;
    logic [63:0]       tc;
    nk_ts_t            ts;
    nk_ts_t            ts_mono;
  } nk_sync_rec_t;

  // A sync frame generated by the node, sent as a timed frame
  typedef struct packed {
    logic [TIME_NS_W-1:0] launch;
    nk_sync_type_e        ftype;
    logic [15:0]          cycle;
    logic [7:0]           membership;
    logic [VL_W-1:0]      vl;
    logic [47:0]          sa;
  } nk_sync_gen_t;

  // ==========================================================================
  // Host port
  // ==========================================================================

  // Receive rings by class: TT and sync frames share ring 0
  localparam int NUM_HOST_RINGS = 3;

  // Frame details handed to the host port with the first word of a frame
  typedef struct packed {
    nk_class_e         cls;
    logic [PORT_W-1:0] in_port;
    logic [VL_W-1:0]   vl;
    nk_ts_t            ts;
  } nk_host_meta_t;

  // ==========================================================================
  // Fixed latencies
  // ==========================================================================

  // Core cycles from a granted read request to its first word
  localparam int RD_LATENCY = 4;

endpackage
