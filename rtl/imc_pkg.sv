// Shared types and constants of the compression controller
package imc_pkg;

  // Geometry
  localparam int NUM_TENANTS = 4;
  localparam int TENANT_W = 2;
  localparam int HOST_ADDR_W = 40;
  localparam int HOST_ID_W = 8;
  localparam int DATA_W = 512;
  localparam int STRB_W = DATA_W / 8;
  localparam int LINE_BYTES = 64;
  localparam int LINES_PER_PAGE = 64;
  localparam int LINE_W = 6;
  localparam int PAGE_OFFSET_W = 12;
  localparam int HPN_W = 24;
  localparam int DRAM_ADDR_W = 35;
  localparam int CHUNK_PTR_W = DRAM_ADDR_W - 6;

  // Host ingress
  localparam int NUM_TRACKERS = 96;
  localparam int TRK_W = 7;
  localparam int RSVD_TRACKERS = 16;
  localparam int SHARED_TRACKERS = NUM_TRACKERS - NUM_TENANTS * RSVD_TRACKERS;
  localparam int BUF_LINES = 64;
  localparam int BUF_W = 6;

  // Translation cache
  localparam int CACHE_SETS = 128;
  localparam int CACHE_WAYS = 8;
  localparam int SET_W = 7;
  localparam int NUM_MSHRS = 18;
  localparam int MSHRS_PER_TENANT = 3;
  localparam int MSHRS_FOR_JOBS = 6;
  localparam int ENTRY_W = 256;
  localparam int ENTRY_BYTES = ENTRY_W / 8;

  // Layouts
  localparam int MAX_EXC = 8;
  localparam int EXC_W = 3;
  localparam int EXC_COUNT_W = 4;
  localparam int NUM_BLOCKS = 4;
  localparam int BLOCK_LEN_W = 11;
  localparam int NUM_CLASSES = 7;
  localparam int CLASS_W = 3;

  // Migration engine
  localparam int NUM_JOBS = 2;
  localparam int JOB_W = 1;
  localparam int BG_BURST_MAX = 16;
  localparam int LOOKUP_ID_W = 3;
  localparam logic [LOOKUP_ID_W-1:0] LOOKUP_ID_SCAN_BASE = 3'd4;
  localparam int SCAN_SLOTS = 4;

  // Memory port
  localparam int NUM_RD_SLOTS = 64;
  localparam int NUM_WR_SLOTS = 32;
  localparam int MEM_ID_W = 6;
  localparam int MEM_LEN_W = 8;
  localparam int MEM_CTX_W = 16;
  localparam int MEM_USER_W = 5;
  localparam int NUM_MEM_SRC = 4;
  localparam int MEM_SRC_W = 2;
  localparam int NUM_MEM_RD_SRC = 3 + 2 * NUM_TENANTS;
  localparam int MEM_RD_SRC_W = 4;
  localparam int NUM_MEM_WR_SRC = 3 + NUM_TENANTS;
  localparam int MEM_WR_SRC_W = 3;
  localparam int MEM_BURST_MAX = 16;
  localparam int BG_WINDOW = 4096;
  localparam int BG_SUBWINDOW = 256;
  localparam int BG_SHARE_W = 13;
  localparam int WEIGHT_W = 4;

  // Control
  localparam int APB_ADDR_W = 16;
  localparam int APB_DATA_W = 32;
  localparam int COUNTER_W = 64;
  localparam int USAGE_W = 36;

  // Memory port units, which also index the write data streams
  typedef enum logic [MEM_SRC_W-1:0] {
    SRC_XLAT  = 2'd0,
    SRC_ALLOC = 2'd1,
    SRC_MIGR  = 2'd2,
    SRC_HOT   = 2'd3
  } mem_src_e;

  // Request paths. The first three are the units other than the hot unit. Read paths then
  // hold the translation fills of tenant t at SRC_FILL + t (SRC_XLAT carries job fills only)
  // and the hot unit's reads of tenant t at SRC_HOT_RD + t, and write paths hold the hot
  // unit's writes of tenant t at SRC_HOT_WR + t. Every hot write path sends its beats on the
  // SRC_HOT stream.
  localparam int SRC_FILL = 3;
  localparam int SRC_HOT_RD = SRC_FILL + NUM_TENANTS;
  localparam int SRC_HOT_WR = 3;

  typedef enum logic [1:0] {
    RESP_OKAY   = 2'd0,
    RESP_EXOKAY = 2'd1,
    RESP_SLVERR = 2'd2,
    RESP_DECERR = 2'd3
  } axi_resp_e;

  typedef enum logic [1:0] {
    BURST_FIXED = 2'd0,
    BURST_INCR  = 2'd1,
    BURST_WRAP  = 2'd2
  } axi_burst_e;

  typedef enum logic [1:0] {
    CLASS_META = 2'd0,
    CLASS_MIGR = 2'd1,
    CLASS_DATA = 2'd2
  } mem_class_e;

  // Mapping entry
  typedef enum logic [1:0] {
    PAGE_ZERO = 2'd0,
    PAGE_HOT  = 2'd1,
    PAGE_COLD = 2'd2
  } page_type_e;

  typedef enum logic [1:0] {
    SLOT_0  = 2'd0,
    SLOT_16 = 2'd1,
    SLOT_32 = 2'd2,
    SLOT_64 = 2'd3
  } slot_size_e;

  // Chunk classes, 64 B << class
  typedef enum logic [CLASS_W-1:0] {
    CHUNK_64B  = 3'd0,
    CHUNK_128B = 3'd1,
    CHUNK_256B = 3'd2,
    CHUNK_512B = 3'd3,
    CHUNK_1KB  = 3'd4,
    CHUNK_2KB  = 3'd5,
    CHUNK_4KB  = 3'd6
  } chunk_class_e;

  typedef struct packed {
    logic [69:0] reserved;
    logic [MAX_EXC-1:0][LINE_W-1:0] exc_line;
    logic [EXC_COUNT_W-1:0] exc_count;
    logic [EXC_COUNT_W-1:0] exc_cap;
    slot_size_e slot_size;
    chunk_class_e chunk_class;
    logic [CHUNK_PTR_W-1:0] chunk_ptr;
  } hot_layout_t;

  typedef struct packed {
    logic [BLOCK_LEN_W-1:0] len;
    logic [CHUNK_PTR_W-1:0] ptr;
  } cold_block_t;

  typedef struct packed {
    cold_block_t [NUM_BLOCKS-1:0] block;
  } cold_layout_t;

  typedef union packed {
    hot_layout_t hot;
    cold_layout_t cold;
  } page_layout_u;

  typedef struct packed {
    logic [23:0] reserved;
    page_layout_u layout;
    logic [LINES_PER_PAGE-1:0] zero_map;
    logic [3:0] reserved_low;
    logic [TENANT_W-1:0] owner;
    page_type_e ptype;
  } entry_t;

  // Hot line encodings, held in the first byte of a 16 B or 32 B slot
  typedef enum logic [7:0] {
    ENC_REP8 = 8'h01,
    ENC_B8D1 = 8'h02,
    ENC_B4D1 = 8'h03,
    ENC_B8D2 = 8'h04,
    ENC_B8D3 = 8'h05
  } line_enc_e;

  // Host request dispatched by imc_ingress
  typedef struct packed {
    logic [TRK_W-1:0] tag;
    logic [TENANT_W-1:0] tenant;
    logic write;
    logic [HPN_W-1:0] hpn;
    logic [LINE_W-1:0] first_line;
    logic [LINE_W-1:0] last_line;
    logic [BUF_W-1:0] buf_base;
  } host_req_t;

  // Looked-up host request handed from imc_xlat to imc_hot
  typedef struct packed {
    host_req_t req;
    logic err;
    entry_t entry;
  } hot_req_t;

  typedef enum logic [1:0] {
    PARK_NONE     = 2'd0,
    PARK_OVERFLOW = 2'd1,
    PARK_ZERO_WR  = 2'd2,
    PARK_COLD     = 2'd3
  } park_reason_e;

  // Request completion, to imc_ingress
  typedef struct packed {
    logic [TRK_W-1:0] tag;
    axi_resp_e resp;
    logic replay;
    park_reason_e park;
    logic [LINE_W-1:0] park_line;
  } req_done_t;

  // Parked request handed to imc_migrate
  typedef struct packed {
    logic [TRK_W-1:0] tag;
    logic [TENANT_W-1:0] tenant;
    logic write;
    park_reason_e reason;
    logic [HPN_W-1:0] hpn;
    logic [LINE_W-1:0] first_line;
    logic [LINE_W-1:0] last_line;
    logic [BUF_W-1:0] buf_base;
  } park_req_t;

  typedef struct packed {
    logic [JOB_W-1:0] job;
    logic [TENANT_W-1:0] tenant;
    logic [HPN_W-1:0] hpn;
  } hold_req_t;

  // Demotion queued by the epoch scanner
  typedef struct packed {
    logic [TENANT_W-1:0] tenant;
    logic [HPN_W-1:0] hpn;
  } demote_req_t;

  // Job and scanner lookups at imc_xlat, answered by id (buffer index, or the scanner's slot)
  typedef struct packed {
    logic [LOOKUP_ID_W-1:0] job;
    logic noalloc;
    logic [TENANT_W-1:0] tenant;
    logic [HPN_W-1:0] hpn;
  } job_lookup_t;

  typedef struct packed {
    logic [LOOKUP_ID_W-1:0] job;
    logic hit;
    logic err;
    entry_t entry;
  } job_entry_t;

  // Atomic entry updates at imc_xlat
  typedef enum logic [1:0] {
    UPD_SET_ZERO    = 2'd0,
    UPD_CLR_ZERO    = 2'd1,
    UPD_CLAIM_EXC   = 2'd2,
    UPD_WRITE_ENTRY = 2'd3
  } upd_op_e;

  typedef struct packed {
    logic [TRK_W-1:0] tag;
    upd_op_e op;
    logic [TENANT_W-1:0] tenant;
    logic [HPN_W-1:0] hpn;
    logic [LINE_W-1:0] line;
    entry_t entry;
  } entry_upd_t;

  typedef struct packed {
    logic [TRK_W-1:0] tag;
    logic overflow;
    logic err;
    logic [EXC_W-1:0] exc_idx;
  } entry_upd_rsp_t;

  // Memory port
  typedef struct packed {
    logic [DRAM_ADDR_W-1:0] addr;
    logic [MEM_LEN_W-1:0] len;
    logic [TENANT_W-1:0] tenant;
    mem_class_e mclass;
    logic bg;
    logic [MEM_CTX_W-1:0] ctx;
  } mem_req_t;

  typedef struct packed {
    logic [MEM_CTX_W-1:0] ctx;
    logic [MEM_LEN_W-1:0] beat;
    logic last;
    axi_resp_e resp;
    logic [DATA_W-1:0] data;
  } mem_rdata_t;

  typedef struct packed {
    logic last;
    logic [STRB_W-1:0] strb;
    logic [DATA_W-1:0] data;
  } mem_wdata_t;

  typedef struct packed {
    logic [MEM_CTX_W-1:0] ctx;
    axi_resp_e resp;
  } mem_bresp_t;

  typedef struct packed {
    mem_class_e mclass;
    logic bg;
    logic [TENANT_W-1:0] tenant;
  } mem_user_t;

  // Allocator. A close request allocates nothing: it closes the control block if the image
  // flag is set and is answered like an allocation, without a chunk.
  typedef struct packed {
    logic close;
    logic [JOB_W-1:0] job;
    logic [TENANT_W-1:0] tenant;
    chunk_class_e cclass;
  } alloc_req_t;

  typedef struct packed {
    logic [JOB_W-1:0] job;
    logic ok;
    logic err;  // with ok clear, a DRAM error rather than no space or quota
    logic [CHUNK_PTR_W-1:0] ptr;
  } alloc_rsp_t;

  typedef struct packed {
    logic [TENANT_W-1:0] tenant;
    chunk_class_e cclass;
    logic [CHUNK_PTR_W-1:0] ptr;
  } free_req_t;

  typedef struct packed {
    logic [JOB_W-1:0] job;
    logic [TENANT_W-1:0] tenant;
    logic [USAGE_W-1:0] alloc_bytes;
  } resv_req_t;

  // Per-tenant counters, indexed as in the register map
  typedef enum logic [4:0] {
    CNT_HOST_RD        = 5'd0,
    CNT_HOST_WR        = 5'd1,
    CNT_MEM_RD_BEATS   = 5'd2,
    CNT_MEM_WR_BEATS   = 5'd3,
    CNT_XLAT_HIT       = 5'd4,
    CNT_XLAT_MISS      = 5'd5,
    CNT_HOT_LINE_RD    = 5'd6,
    CNT_COLD_LINE_RD   = 5'd7,
    CNT_ZERO_LINE_RD   = 5'd8,
    CNT_PROMOTIONS     = 5'd9,
    CNT_PROMO_SKIPPED  = 5'd10,
    CNT_DEMOTIONS      = 5'd11,
    CNT_DEMO_ABANDONED = 5'd12,
    CNT_RELAYOUTS      = 5'd13,
    CNT_ERR_PARTITION  = 5'd14,
    CNT_ERR_DISABLED   = 5'd15,
    CNT_ERR_BURST      = 5'd16,
    CNT_ERR_MEMORY     = 5'd17,
    CNT_ERR_SPACE      = 5'd18,
    CNT_QUOTA_REFUSALS = 5'd19,
    CNT_JOB_ERRORS     = 5'd20,
    CNT_RELEASED_PAGES = 5'd21
  } counter_e;

  localparam int NUM_COUNTERS = 22;

  // Helpers
  function automatic logic [DRAM_ADDR_W-1:0] chunk_addr(input logic [CHUNK_PTR_W-1:0] ptr);
    return {ptr, 6'd0};
  endfunction

  function automatic logic [12:0] class_bytes(input chunk_class_e cclass);
    return 13'd64 << cclass;
  endfunction

  function automatic logic [6:0] slot_bytes(input slot_size_e size);
    case (size)
      SLOT_16: return 7'd16;
      SLOT_32: return 7'd32;
      SLOT_64: return 7'd64;
      default: return 7'd0;
    endcase
  endfunction

endpackage
