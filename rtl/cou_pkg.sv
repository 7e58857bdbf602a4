// =============================================================================
// cou_pkg.sv : shared types, sizes and encodings
// =============================================================================

package cou_pkg;

  // ===========================================================================
  // Geometry
  // ===========================================================================
  localparam int NUM_PORTS = 4;
  localparam int NUM_REQS = 5;
  localparam int MAINT_REQ = 4;
  localparam int NUM_PC = 2;
  localparam int NUM_PHASES = 2;
  localparam int NUM_BANKS = 16;
  localparam int NUM_GROUPS = 4;
  localparam int NUM_VBAS = 8;
  localparam int BANK_W = 4;
  localparam int GROUP_W = 2;
  localparam int VBA_W = 3;
  localparam int ROW_W = 14;
  localparam int COL_W = 5;
  localparam int REQ_W = 3;

  // AXI
  localparam int AXI_ADDR_W = 30;
  localparam int AXI_ID_W = 6;
  localparam int AXI_USER_W = 1;
  localparam int AXI_DATA_W = 512;
  localparam int AXI_STRB_W = AXI_DATA_W / 8;
  localparam int ROW_BEATS = 64;

  // DRAM data
  localparam int WORD_W = 64;
  localparam int CHECK_W = 8;
  localparam int NUM_WORDS = AXI_DATA_W / WORD_W;
  localparam int NUM_LANES = 9;
  localparam int LANE_BEAT_W = 8;
  localparam int PHY_DATA_W = NUM_WORDS * (WORD_W + CHECK_W);

  // Queues and buffers
  localparam int RD_ENTRIES = 64;
  localparam int WR_ENTRIES = 32;
  localparam int RD_ENTRY_W = 6;
  localparam int WR_ENTRY_W = 5;
  localparam int MAX_BURSTS = 32;
  localparam int BURST_W = 5;
  localparam int RB_SLOTS = 128;
  localparam int RB_SLOT_W = 7;
  localparam int WB_PORT_SLOTS = 64;
  localparam int WB_MAINT_SLOTS = 64;
  localparam int WB_SLOTS = NUM_PORTS * WB_PORT_SLOTS + WB_MAINT_SLOTS;
  localparam int WB_SLOT_W = 9;
  localparam int WB_OFFSET_W = 6;
  localparam int RMW_SLOTS = 4;
  localparam int RMW_W = 2;

  // Timing
  localparam int TIMING_W = 16;
  localparam int SHORT_T_W = 8;
  localparam int RDLAT_W = 6;

  // Recovery after a core reset alone, in controller cycles. Covers tRFCpb
  // up to 480 ns plus tRREFD for every supported device, because the
  // programmed timings have just returned to their defaults.
  localparam int RECOVERY_CYCLES = 320;

  // PHY control and probe-tap sets
  localparam int PHYCTL_INDEX_W = 7;
  localparam int PHYCTL_VALUE_W = 8;
  localparam int PROBE_W = 3;
  localparam int NUM_PROBE_SETS = 4;

  // APB
  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;

  // ===========================================================================
  // Scalar types
  // ===========================================================================
  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [GROUP_W-1:0] group_t;
  typedef logic [VBA_W-1:0] vba_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [COL_W-1:0] col_t;
  typedef logic [REQ_W-1:0] req_id_t;
  typedef logic [AXI_ADDR_W-1:0] axi_addr_t;
  typedef logic [AXI_ID_W-1:0] axi_id_t;
  typedef logic [AXI_DATA_W-1:0] axi_data_t;
  typedef logic [AXI_STRB_W-1:0] axi_strb_t;
  typedef logic [NUM_WORDS-1:0] word_mask_t;
  typedef logic [PHY_DATA_W-1:0] phy_data_t;
  typedef logic [NUM_LANES-1:0] lane_mask_t;
  typedef logic [BURST_W-1:0] burst_t;
  typedef logic [RB_SLOT_W-1:0] rb_slot_t;
  typedef logic [WB_SLOT_W-1:0] wb_slot_t;
  typedef logic [RMW_W-1:0] rmw_idx_t;
  typedef logic [RD_ENTRY_W-1:0] rd_entry_t;
  typedef logic [WR_ENTRY_W-1:0] wr_entry_t;
  typedef logic [TIMING_W-1:0] tck_t;
  typedef logic [SHORT_T_W-1:0] short_tck_t;

  // Probe-tap set of a column command, 0 for the main taps
  typedef logic [PROBE_W-1:0] probe_t;

  // AXI burst and response codes
  typedef enum logic [1:0] {
    BURST_FIXED = 2'b00,
    BURST_INCR  = 2'b01,
    BURST_WRAP  = 2'b10
  } axi_burst_e;

  typedef enum logic [1:0] {
    RESP_OKAY   = 2'b00,
    RESP_SLVERR = 2'b10
  } axi_resp_e;

  // ===========================================================================
  // DRAM commands
  // ===========================================================================
  typedef enum logic [3:0] {
    CMD_NOP   = 4'd0,
    CMD_ACT   = 4'd1,
    CMD_PRE   = 4'd2,
    CMD_PREA  = 4'd3,
    CMD_RD    = 4'd4,
    CMD_RDA   = 4'd5,
    CMD_WR    = 4'd6,
    CMD_WRA   = 4'd7,
    CMD_REFPB = 4'd8,
    CMD_MRS   = 4'd9
  } cmd_e;

  // One command phase at the PHY. MRS carries the mode register number in
  // bank and the opcode in row.
  typedef struct packed {
    logic  valid;
    cmd_e  kind;
    bank_t bank;
    row_t  row;
    col_t  col;
    probe_t probe;
  } phy_cmd_t;

  // ===========================================================================
  // Front end to back end
  // ===========================================================================
  // Request at the head of a port's queue for one pseudo-channel. slot is the
  // return-buffer slot (reads, low RB_SLOT_W bits) or the write-buffer slot
  // (writes). bank is the physical bank of a column request or bank A of the
  // VBA of a row request.
  typedef struct packed {
    logic       write;
    logic       row;
    bank_t      bank;
    row_t       row_addr;
    col_t       col;
    wb_slot_t   slot;
    burst_t     burst;
    word_mask_t word_en;
    word_mask_t word_partial;
    probe_t     probe;
  } req_t;

  // Request as admitted by the QoS arbiter
  typedef struct packed {
    req_id_t src;
    req_t    req;
  } adm_t;

  // ===========================================================================
  // Column scheduler to command arbiter
  // ===========================================================================
  // Tag of a column read, carried in issue order to the read path
  typedef enum logic [1:0] {
    RTAG_CLIENT = 2'd0,
    RTAG_MAINT  = 2'd1,
    RTAG_RMW    = 2'd2
  } rtag_kind_e;

  typedef struct packed {
    rtag_kind_e kind;
    req_id_t    src;
    rb_slot_t   slot;
    rmw_idx_t   rmw;
    bank_t      bank;
    row_t       row;
    col_t       col;
  } rtag_t;

  // Write launch descriptor, carried from WR issue to data launch
  typedef struct packed {
    wb_slot_t   slot;
    req_id_t    src;
    word_mask_t word_en;
    logic       merge;
    rmw_idx_t   rmw;
  } wtag_t;

  // Column command offered by the column scheduler
  typedef struct packed {
    logic  valid;
    cmd_e  kind;
    bank_t bank;
    row_t  row;
    col_t  col;
    probe_t probe;
    rtag_t rtag;
    wtag_t wtag;
  } col_cmd_t;

  // Row-class command (ACT, PRE, PREA, REFPB, MRS) offered to the arbiter
  typedef struct packed {
    logic  valid;
    cmd_e  kind;
    bank_t bank;
    row_t  row;
  } row_cmd_t;

  // Command as issued, with its phase, for the tracker and the data path
  typedef struct packed {
    logic  valid;
    cmd_e  kind;
    bank_t bank;
    row_t  row;
    col_t  col;
    probe_t probe;
  } issued_cmd_t;

  // ===========================================================================
  // Row path and refresh
  // ===========================================================================
  // Row entries per direction per pseudo-channel, reads first in the queue
  localparam int ROW_ENTRIES = 4;
  localparam int ROW_QUEUE_N = 2 * ROW_ENTRIES;
  localparam int PORT_W = 2;

  typedef logic [PORT_W-1:0] port_t;

  // Queued row request as admission sees it for the block order
  typedef struct packed {
    logic    valid;
    vba_t    vba;
    row_t    row;
    req_id_t src;
  } row_entry_t;

  // Four-state VBA model of the row path
  typedef enum logic [1:0] {
    VBA_IDLE       = 2'd0,
    VBA_READING    = 2'd1,
    VBA_WRITING    = 2'd2,
    VBA_REFRESHING = 2'd3
  } vba_state_e;

  // REFPB offered by the refresh engine. A forced batch is at its cap and
  // goes ahead of every other row-class command.
  typedef struct packed {
    logic  valid;
    logic  forced;
    bank_t bank;
  } ref_cmd_t;

  // ===========================================================================
  // Timing table (all values in tCK except rd_lat, in controller cycles)
  // ===========================================================================
  typedef struct packed {
    short_tck_t         t_rrds;
    short_tck_t         t_rrdl;
    short_tck_t         t_ccds;
    short_tck_t         t_ccdl;
    short_tck_t         t_rc;
    short_tck_t         t_rcdrd;
    short_tck_t         t_rcdwr;
    short_tck_t         t_ras;
    short_tck_t         t_rp;
    short_tck_t         t_rtp;
    short_tck_t         t_wr;
    tck_t               t_rfcpb;
    short_tck_t         t_rrefd;
    short_tck_t         t_faw;
    short_tck_t         t_rtw;
    short_tck_t         t_wtr;
    short_tck_t         t_r2rs;
    short_tck_t         t_w2ws;
    tck_t               t_refipb;
    short_tck_t         rl;
    short_tck_t         wl;
    logic [RDLAT_W-1:0] rd_lat;
  } timing_t;

  localparam timing_t TIMING_DEFAULT = '{
      t_rrds: 8'd3,
      t_rrdl: 8'd4,
      t_ccds: 8'd2,
      t_ccdl: 8'd4,
      t_rc: 8'd48,
      t_rcdrd: 8'd15,
      t_rcdwr: 8'd11,
      t_ras: 8'd33,
      t_rp: 8'd15,
      t_rtp: 8'd8,
      t_wr: 8'd16,
      t_rfcpb: 16'd299,
      t_rrefd: 8'd9,
      t_faw: 8'd16,
      t_rtw: 8'd8,
      t_wtr: 8'd8,
      t_r2rs: 8'd69,
      t_w2ws: 8'd69,
      t_refipb: 16'd4157,
      rl: 8'd14,
      wl: 8'd10,
      rd_lat: 6'd16
  };

  // ===========================================================================
  // Configuration from the register file
  // ===========================================================================
  localparam int WEIGHT_W = 8;
  localparam int QUANTUM_W = 8;
  localparam int DEFICIT_W = 16;
  localparam int AGE_W = 12;
  localparam int RESV_RD_W = 6;
  localparam int RESV_WR_W = 5;
  localparam int WMARK_W = 6;
  localparam int HITCAP_W = 6;
  localparam int COUNT_W = 32;
  localparam int LAT_W = 16;
  localparam int REF_CAP_W = 4;
  localparam int DRIFT_PERIOD_W = 24;
  localparam int DRIFT_BUDGET_W = 16;

  typedef struct packed {
    logic [NUM_PC-1:0] pc_mask;
    bank_t             bank_lo;
    bank_t             bank_hi;
  } partition_t;

  typedef struct packed {
    logic [NUM_REQS-1:0][WEIGHT_W-1:0]  weight;
    logic [QUANTUM_W-1:0]               quantum;
    logic [DEFICIT_W-1:0]               deficit_cap;
    logic [AGE_W-1:0]                   age_cap;
    logic [NUM_REQS-1:0][RESV_RD_W-1:0] resv_rd;
    logic [NUM_REQS-1:0][RESV_WR_W-1:0] resv_wr;
    logic [AGE_W-1:0]                   row_age;
  } qos_cfg_t;

  // Round credit of the row choice, up to two rounds of a weight
  localparam int ROW_CREDIT_W = WEIGHT_W + 1;

  typedef logic [ROW_CREDIT_W-1:0] row_credit_t;

  // Cycles for which a row read head may be held to keep entries for ports
  // ahead of it in the row round
  localparam int ROW_KEEP_LIMIT = 128;

  // Class of a head request at admission, in the order in which the classes
  // are checked. ID order, return order and return space are decided in the
  // ports, which do not offer such a head.
  typedef enum logic [3:0] {
    HEAD_STOPPED  = 4'd1,
    HEAD_REFRESH  = 4'd2,
    HEAD_OWNED    = 4'd3,
    HEAD_BLOCK    = 4'd4,
    HEAD_TOKEN    = 4'd5,
    HEAD_ID_ORDER = 4'd6,
    HEAD_RETURN   = 4'd7,
    HEAD_RSV      = 4'd8,
    HEAD_SPACE    = 4'd9,
    HEAD_KEEP     = 4'd10,
    HEAD_ELIGIBLE = 4'd11
  } head_class_e;

  typedef struct packed {
    logic [WMARK_W-1:0]  wr_high;
    logic [WMARK_W-1:0]  wr_low;
    logic [AGE_W-1:0]    wr_age_cap;
    logic [HITCAP_W-1:0] hit_cap;
  } sched_cfg_t;

  // ===========================================================================
  // Error log and status
  // ===========================================================================
  typedef struct packed {
    logic               valid;
    logic               pc;
    bank_t              bank;
    row_t               row;
    col_t               col;
    logic [2:0]         word;
    logic [CHECK_W-1:0] syndrome;
    logic               uncorrectable;
  } ecc_event_t;

  // ===========================================================================
  // PHY control port
  // ===========================================================================
  typedef enum logic [2:0] {
    PHYCTL_GATE     = 3'd0,
    PHYCTL_RD_MAIN  = 3'd1,
    PHYCTL_RD_PROBE = 3'd2,
    PHYCTL_WR_MAIN  = 3'd3,
    PHYCTL_WR_PROBE = 3'd4,
    PHYCTL_VREF     = 3'd5,
    PHYCTL_COMMIT   = 3'd6
  } phyctl_sel_e;

  // ===========================================================================
  // Address map helpers
  // ===========================================================================
  function automatic logic addr_pc(axi_addr_t addr);
    return addr[12];
  endfunction

  function automatic vba_t addr_vba(axi_addr_t addr);
    return addr[15:13];
  endfunction

  function automatic bank_t vba_bank_a(vba_t vba);
    return {vba[2], 1'b0, vba[1:0]};
  endfunction

  function automatic bank_t addr_bank(axi_addr_t addr);
    return {addr[15], addr[6], addr[14:13]};
  endfunction

  function automatic vba_t bank_vba(bank_t bank);
    return {bank[3], bank[1:0]};
  endfunction

  function automatic group_t bank_group(bank_t bank);
    return bank[3:2];
  endfunction

  function automatic row_t addr_row(axi_addr_t addr);
    return addr[29:16];
  endfunction

  function automatic col_t addr_col(axi_addr_t addr);
    return addr[11:7];
  endfunction

  // Maintenance region: top 4 KB block of VBA 7 in each pseudo-channel
  function automatic logic addr_is_maint(axi_addr_t addr);
    return (addr[29:16] == '1) && (addr[15:13] == 3'd7);
  endfunction

  // Write-buffer slot base of a requester within a pseudo-channel
  function automatic wb_slot_t wb_base(req_id_t src);
    return wb_slot_t'(src) << WB_OFFSET_W;
  endfunction

  // ===========================================================================
  // Command classes
  // ===========================================================================
  function automatic logic is_col_kind(cmd_e kind);
    return (kind == CMD_RD) || (kind == CMD_RDA) || (kind == CMD_WR) || (kind == CMD_WRA);
  endfunction

  function automatic logic is_row_kind(cmd_e kind);
    return (kind == CMD_ACT) || (kind == CMD_PRE) || (kind == CMD_PREA)
        || (kind == CMD_REFPB) || (kind == CMD_MRS);
  endfunction

endpackage
