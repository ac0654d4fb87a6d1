// Types and sizes of the translation cache
package imc_xlat_pkg;
  import imc_pkg::*;

  // Arrays
  localparam int WAY_W = 3;
  localparam int CACHE_TAG_W = HPN_W - SET_W;
  localparam int NUM_BANKS = 4;
  localparam int BANK_W = 2;
  localparam int ROW_W = SET_W - BANK_W + WAY_W;
  localparam int PLRU_W = CACHE_WAYS - 1;

  // Miss registers, grouped by class: tenant t owns 3t to 3t + 2, jobs own 12 to 17
  localparam int MSHR_W = 5;
  localparam int NUM_MCLASSES = NUM_TENANTS + 1;
  localparam int MCLASS_W = 3;
  localparam int JOB_MCLASS = NUM_TENANTS;
  localparam int INFLIGHT_W = 3;

  // Outstanding limits per source
  localparam int HOST_CAP = 3;
  localparam int UPD_CAP = 2;
  localparam int JOB_CAP = 6;
  localparam int CAP_W = 3;
  localparam int SCAN_RESERVE = 2;

  // Requests waiting on a miss register
  localparam int NUM_WAITERS = NUM_TENANTS * (HOST_CAP + UPD_CAP) + JOB_CAP;
  localparam int WAITER_W = 5;

  // Write-back buffer and write data queue
  localparam int NUM_WB = 4;
  localparam int WB_W = 2;
  localparam int WQ_DEPTH = 4;
  localparam int BEAT_W = HPN_W - 1;
  localparam int BURST_BEATS = BG_BURST_MAX;

  // Memory contexts: bit 15 marks an initialization write
  localparam int CTX_INIT_BIT = MEM_CTX_W - 1;

  typedef enum logic [2:0] {
    OP_HOST       = 3'd0,
    OP_HOT_UPD    = 3'd1,
    OP_JOB_LOOKUP = 3'd2,
    OP_JOB_UPD    = 3'd3,
    OP_FILL       = 3'd4,
    OP_FLUSH      = 3'd5
  } op_kind_e;

  typedef enum logic [2:0] {
    M_FREE    = 3'd0,
    M_WAIT_WB = 3'd1,
    M_PEND    = 3'd2,
    M_READ    = 3'd3,
    M_FILLED  = 3'd4,
    M_FILLING = 3'd5,
    M_REPLAY  = 3'd6
  } mshr_state_e;

  // One request as it waits and travels down the pipeline. Updates keep their line in
  // first_line, and job requests their job number in tag.
  typedef struct packed {
    op_kind_e kind;
    logic [TENANT_W-1:0] tenant;
    logic [TRK_W-1:0] tag;
    logic write;
    logic [LINE_W-1:0] first_line;
    logic [LINE_W-1:0] last_line;
    logic [BUF_W-1:0] buf_base;
    upd_op_e upd_op;
    logic noalloc;
  } waiter_t;

  typedef struct packed {
    waiter_t req;
    logic [HPN_W-1:0] hpn;
    logic replay;
    logic any_way;
    logic [MSHR_W-1:0] mshr;
  } pipe_op_t;

  // Decisions of the lookup stage, carried to the data stages
  typedef struct packed {
    pipe_op_t op;
    logic write;
    logic [BANK_W-1:0] bank;
    logic [ROW_W-1:0] row;
    logic err;
    logic hit;
    logic use_mshr_data;
    logic wb_push;
    logic [WB_W-1:0] wb_idx;
    logic respond;
    logic mshr_done;
  } stage_t;

  typedef enum logic [2:0] {
    MODE_RUN         = 3'd0,
    MODE_FLUSH_SWEEP = 3'd1,
    MODE_FLUSH_DRAIN = 3'd2,
    MODE_INIT_DRAIN  = 3'd3,
    MODE_INIT_WRITE  = 3'd4
  } mode_e;

  typedef enum logic [1:0] {
    HOLD_EMPTY     = 2'd0,
    HOLD_WAIT      = 2'd1,
    HOLD_ISSUED    = 2'd2,
    HOLD_COMMITTED = 2'd3
  } hold_state_e;

  function automatic logic [MCLASS_W-1:0] req_mclass(input op_kind_e kind,
                                                     input logic [TENANT_W-1:0] tenant);
    return (kind == OP_JOB_LOOKUP || kind == OP_JOB_UPD) ? MCLASS_W'(JOB_MCLASS) :
        MCLASS_W'(tenant);
  endfunction

endpackage
