// Issue stage of the translation cache. One op a cycle enters the lookup pipeline: fills and
// replays from the miss registers first, then the flush sweep, then the four request ports in
// round robin. A port is taken only while its tenant (or the jobs) has a miss register to spare
// and room under its outstanding limit, so one tenant's misses never hold another tenant back.
module imc_xlat_issue
  import imc_pkg::*;
  import imc_xlat_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Request ports
    input  logic        i_host_valid,
    output logic        o_host_ready,
    input  host_req_t   i_host,
    output logic [NUM_TENANTS-1:0] o_host_room,
    input  logic        i_hot_upd_valid,
    output logic        o_hot_upd_ready,
    // verilator lint_off UNUSEDSIGNAL
    // Field updates carry no entry, so its bits are left unread.
    input  entry_upd_t  i_hot_upd,
    // verilator lint_on UNUSEDSIGNAL
    input  logic        i_job_lookup_valid,
    output logic        o_job_lookup_ready,
    input  job_lookup_t i_job_lookup,
    input  logic        i_job_upd_valid,
    output logic        o_job_upd_ready,
    input  entry_upd_t  i_job_upd,
    output entry_t      o_commit_entry,

    // Answers that end an outstanding request
    input logic                i_host_answer,
    input logic [TENANT_W-1:0] i_host_answer_tenant,
    input logic                i_upd_answer,
    input logic [TENANT_W-1:0] i_upd_answer_tenant,
    input logic                i_job_answer,
    input logic                i_commit_answer,

    // Miss registers
    input  logic    [NUM_MCLASSES-1:0][CAP_W-1:0] i_mshr_free,
    input  logic                                  i_mshr_issue_valid,
    input  logic    [      MSHR_W-1:0]            i_mshr_issue_idx,
    input  logic                                  i_mshr_issue_fill,
    input  logic                                  i_mshr_issue_any_way,
    input  logic    [       HPN_W-1:0]            i_mshr_issue_hpn,
    input  waiter_t                               i_mshr_issue_req,
    output logic                                  o_mshr_take,

    // Pipeline state
    input logic                    i_block_bank_valid,
    input logic     [  BANK_W-1:0] i_block_bank,
    input logic                    i_s1_valid,
    input op_kind_e                i_s1_kind,
    input logic     [TENANT_W-1:0] i_s1_tenant,
    input logic                    i_s1_replay,
    input logic                    i_commit_ok,
    input logic                    i_commit_retry,
    input logic                    i_flush_advance,
    input logic                    i_pipe_empty,
    input logic                    i_mshr_busy,
    input logic                    i_wb_empty,
    input logic                    i_init_busy,

    // Commands
    input  logic i_init_start,
    output logic o_init_done,
    input  logic i_flush_start,
    output logic o_flush_done,
    output logic o_invalidate_all,

    output logic     o_issue,
    output pipe_op_t o_issue_op,
    output logic     o_quiet
);

  localparam int SOURCES = 4;
  localparam int SOURCE_W = 2;
  localparam int SRC_HOST = 0;
  localparam int SRC_HOT_UPD = 1;
  localparam int SRC_JOB_LOOKUP = 2;
  localparam int SRC_JOB_UPD = 3;

  mode_e mode_r;
  logic flush_pending_r;
  logic init_pending_r;
  logic [SET_W-1:0] flush_set_r;
  logic running;

  hold_state_e hold_r;
  // verilator lint_off UNUSEDSIGNAL
  // A commit always writes the whole entry, so its line field is unread.
  entry_upd_t hold_upd_r;
  // verilator lint_on UNUSEDSIGNAL

  logic [NUM_TENANTS-1:0][CAP_W-1:0] host_count_r;
  logic [NUM_TENANTS-1:0][CAP_W-1:0] upd_count_r;
  logic [CAP_W-1:0] job_count_r;

  logic [NUM_MCLASSES-1:0] mshr_credit;
  logic [SOURCES-1:0] ext_req;
  logic [SOURCES-1:0] ext_grant;
  logic [SOURCE_W-1:0] ext_idx;
  logic ext_valid;
  logic [SOURCES-1:0][BANK_W-1:0] source_bank;
  logic [SOURCES-1:0] bank_ok;
  logic flush_want;
  logic issue_flush;
  logic issue_ext;

  logic scan_lookup;
  logic scan_credit;
  logic job_taken;

  assign running = (mode_r == MODE_RUN);

  // A register is promised to every op that may miss until the op leaves S1
  always_comb begin
    for (int mclass = 0; mclass < NUM_MCLASSES; mclass++) begin
      logic taken;
      taken = i_s1_valid && !i_s1_replay &&
          (i_s1_kind inside {OP_HOST, OP_HOT_UPD, OP_JOB_LOOKUP}) &&
          req_mclass(i_s1_kind, i_s1_tenant) == MCLASS_W'(mclass);
      mshr_credit[mclass] = (i_mshr_free[mclass] > CAP_W'(taken));
    end
    job_taken = i_s1_valid && !i_s1_replay && (i_s1_kind == OP_JOB_LOOKUP);
  end

  // Scanner lookups leave two job registers to the buffers, which have one lookup out each, so
  // a buffer's lookup never waits for a register behind the scanner
  assign scan_lookup = i_job_lookup.job[LOOKUP_ID_W-1];
  assign scan_credit = (i_mshr_free[JOB_MCLASS] > CAP_W'(SCAN_RESERVE) + CAP_W'(job_taken));

  // A write in S3 takes its bank, so nothing may follow two cycles behind it in that bank
  assign source_bank[SRC_HOST]       = i_host.hpn[BANK_W-1:0];
  assign source_bank[SRC_HOT_UPD]    = i_hot_upd.hpn[BANK_W-1:0];
  assign source_bank[SRC_JOB_LOOKUP] = i_job_lookup.hpn[BANK_W-1:0];
  assign source_bank[SRC_JOB_UPD]    = hold_upd_r.hpn[BANK_W-1:0];

  always_comb begin
    for (int source = 0; source < SOURCES; source++) begin
      bank_ok[source] = !(i_block_bank_valid && source_bank[source] == i_block_bank);
    end
  end

  always_comb begin
    ext_req[SRC_HOST] = running && i_host_valid &&
        host_count_r[i_host.tenant] < CAP_W'(HOST_CAP) &&
        mshr_credit[MCLASS_W'(i_host.tenant)] && bank_ok[SRC_HOST];
    ext_req[SRC_HOT_UPD] = running && i_hot_upd_valid &&
        upd_count_r[i_hot_upd.tenant] < CAP_W'(UPD_CAP) &&
        mshr_credit[MCLASS_W'(i_hot_upd.tenant)] && bank_ok[SRC_HOT_UPD];
    ext_req[SRC_JOB_LOOKUP] = running && i_job_lookup_valid && job_count_r < CAP_W'(JOB_CAP) &&
        (scan_lookup ? scan_credit : mshr_credit[JOB_MCLASS]) && bank_ok[SRC_JOB_LOOKUP];
    ext_req[SRC_JOB_UPD] = (hold_r == HOLD_WAIT) && bank_ok[SRC_JOB_UPD];
  end

  assign flush_want = (mode_r == MODE_FLUSH_SWEEP) && !(i_s1_valid && i_s1_kind == OP_FLUSH) &&
      !(i_block_bank_valid && flush_set_r[BANK_W-1:0] == i_block_bank);

  // Priority: miss registers, flush sweep, ports
  assign o_mshr_take = i_mshr_issue_valid;
  assign issue_flush = !i_mshr_issue_valid && flush_want;
  assign issue_ext = !i_mshr_issue_valid && !flush_want && ext_valid;
  assign o_issue = i_mshr_issue_valid || issue_flush || issue_ext;

  imc_rr_arb #(
      .N(SOURCES)
  ) u_source_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (ext_req),
      .i_take     (issue_ext),
      .o_valid    (ext_valid),
      .o_grant    (ext_grant),
      .o_grant_idx(ext_idx)
  );

  assign o_host_ready       = i_rst_n && issue_ext && ext_grant[SRC_HOST];
  assign o_hot_upd_ready    = i_rst_n && issue_ext && ext_grant[SRC_HOT_UPD];
  assign o_job_lookup_ready = i_rst_n && issue_ext && ext_grant[SRC_JOB_LOOKUP];
  assign o_job_upd_ready    = i_rst_n && running && (hold_r == HOLD_EMPTY);

  always_comb begin
    o_issue_op = '0;
    if (i_mshr_issue_valid) begin
      o_issue_op.req     = i_mshr_issue_req;
      o_issue_op.hpn     = i_mshr_issue_hpn;
      o_issue_op.replay  = !i_mshr_issue_fill;
      o_issue_op.any_way = i_mshr_issue_any_way;
      o_issue_op.mshr    = i_mshr_issue_idx;
    end else if (issue_flush) begin
      o_issue_op.req.kind = OP_FLUSH;
      o_issue_op.hpn      = HPN_W'(flush_set_r);
    end else begin
      case (ext_idx)
        SOURCE_W'(SRC_HOST): begin
          o_issue_op.req.kind       = OP_HOST;
          o_issue_op.req.tenant     = i_host.tenant;
          o_issue_op.req.tag        = i_host.tag;
          o_issue_op.req.write      = i_host.write;
          o_issue_op.req.first_line = i_host.first_line;
          o_issue_op.req.last_line  = i_host.last_line;
          o_issue_op.req.buf_base   = i_host.buf_base;
          o_issue_op.hpn            = i_host.hpn;
        end
        SOURCE_W'(SRC_HOT_UPD): begin
          o_issue_op.req.kind       = OP_HOT_UPD;
          o_issue_op.req.tenant     = i_hot_upd.tenant;
          o_issue_op.req.tag        = i_hot_upd.tag;
          o_issue_op.req.upd_op     = i_hot_upd.op;
          o_issue_op.req.first_line = i_hot_upd.line;
          o_issue_op.hpn            = i_hot_upd.hpn;
        end
        SOURCE_W'(SRC_JOB_LOOKUP): begin
          o_issue_op.req.kind    = OP_JOB_LOOKUP;
          o_issue_op.req.tenant  = i_job_lookup.tenant;
          o_issue_op.req.tag     = TRK_W'(i_job_lookup.job);
          o_issue_op.req.noalloc = i_job_lookup.noalloc;
          o_issue_op.hpn         = i_job_lookup.hpn;
        end
        default: begin
          o_issue_op.req.kind   = OP_JOB_UPD;
          o_issue_op.req.tenant = hold_upd_r.tenant;
          o_issue_op.req.tag    = hold_upd_r.tag;
          o_issue_op.req.upd_op = hold_upd_r.op;
          o_issue_op.hpn        = hold_upd_r.hpn;
          o_issue_op.any_way    = 1'b1;
        end
      endcase
    end
  end

  // Job commit holding register, kept until the entry is written so S3 can read it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r <= HOLD_EMPTY;
    end else begin
      case (hold_r)
        HOLD_EMPTY: begin
          if (i_job_upd_valid && o_job_upd_ready) begin
            hold_r <= HOLD_WAIT;
          end
        end
        HOLD_WAIT: begin
          if (issue_ext && ext_grant[SRC_JOB_UPD]) begin
            hold_r <= HOLD_ISSUED;
          end
        end
        HOLD_ISSUED: begin
          if (i_commit_ok) begin
            hold_r <= HOLD_COMMITTED;
          end else if (i_commit_retry) begin
            hold_r <= HOLD_WAIT;
          end
        end
        default: begin
          if (i_commit_answer) begin
            hold_r <= HOLD_EMPTY;
          end
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_job_upd_valid && o_job_upd_ready) begin
      hold_upd_r <= i_job_upd;
    end
  end

  assign o_commit_entry = hold_upd_r.entry;

  // Outstanding requests per source
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      host_count_r <= '0;
      upd_count_r  <= '0;
      job_count_r  <= '0;
    end else begin
      for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
        host_count_r[tenant] <= host_count_r[tenant] +
            CAP_W'(i_host_valid && o_host_ready && i_host.tenant == TENANT_W'(tenant)) -
            CAP_W'(i_host_answer && i_host_answer_tenant == TENANT_W'(tenant));
        upd_count_r[tenant] <= upd_count_r[tenant] +
            CAP_W'(i_hot_upd_valid && o_hot_upd_ready && i_hot_upd.tenant == TENANT_W'(tenant)) -
            CAP_W'(i_upd_answer && i_upd_answer_tenant == TENANT_W'(tenant));
      end
      job_count_r <= job_count_r + CAP_W'(i_job_lookup_valid && o_job_lookup_ready) -
          CAP_W'(i_job_answer);
    end
  end

  // Room for another host lookup, per tenant, after this cycle's changes
  // The ready is late, so both counts it can leave are compared first and the ready picks one.
  logic [NUM_TENANTS-1:0] host_room_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      host_room_r <= '0;
    end else begin
      for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
        logic answered;
        logic taken;
        logic room_taken;
        logic room_kept;
        answered = i_host_answer && i_host_answer_tenant == TENANT_W'(tenant);
        taken = i_host_valid && o_host_ready && i_host.tenant == TENANT_W'(tenant);
        room_taken = host_count_r[tenant] + 1'b1 < CAP_W'(HOST_CAP) + CAP_W'(answered);
        room_kept = host_count_r[tenant] < CAP_W'(HOST_CAP) + CAP_W'(answered);
        host_room_r[tenant] <= taken ? room_taken : room_kept;
      end
    end
  end

  assign o_host_room = host_room_r;

  // Flush and initialization
  assign o_invalidate_all = (mode_r == MODE_INIT_DRAIN) && i_pipe_empty && !i_mshr_busy &&
      i_wb_empty && hold_r == HOLD_EMPTY;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_r          <= MODE_RUN;
      flush_set_r     <= '0;
      flush_pending_r <= 1'b0;
      init_pending_r  <= 1'b0;
      o_flush_done    <= 1'b0;
      o_init_done     <= 1'b0;
    end else begin
      o_flush_done <= 1'b0;
      o_init_done  <= 1'b0;
      if (i_flush_start) begin
        flush_pending_r <= 1'b1;
      end
      if (i_init_start) begin
        init_pending_r <= 1'b1;
      end
      case (mode_r)
        MODE_RUN: begin
          if (init_pending_r) begin
            mode_r         <= MODE_INIT_DRAIN;
            init_pending_r <= i_init_start;
          end else if (flush_pending_r) begin
            mode_r          <= MODE_FLUSH_SWEEP;
            flush_set_r     <= '0;
            flush_pending_r <= i_flush_start;
          end
        end
        MODE_FLUSH_SWEEP: begin
          if (i_flush_advance) begin
            flush_set_r <= flush_set_r + 1'b1;
            if (flush_set_r == SET_W'(CACHE_SETS - 1)) begin
              mode_r <= MODE_FLUSH_DRAIN;
            end
          end
        end
        MODE_FLUSH_DRAIN: begin
          if (i_pipe_empty && i_wb_empty) begin
            mode_r       <= MODE_RUN;
            o_flush_done <= 1'b1;
          end
        end
        MODE_INIT_DRAIN: begin
          if (o_invalidate_all) begin
            mode_r <= MODE_INIT_WRITE;
          end
        end
        default: begin
          if (!i_init_busy) begin
            mode_r      <= MODE_RUN;
            o_init_done <= 1'b1;
          end
        end
      endcase
    end
  end

  assign o_quiet = running && !flush_pending_r && !init_pending_r && hold_r == HOLD_EMPTY &&
      host_count_r == '0 && upd_count_r == '0 && job_count_r == '0;

  // Assertions
  for (genvar tenant = 0; tenant < NUM_TENANTS; tenant++) begin : g_limits
    a_host_limit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      host_count_r[tenant] <= CAP_W'(HOST_CAP) && upd_count_r[tenant] <= CAP_W'(UPD_CAP));
    a_host_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $past(i_rst_n) |-> host_room_r[tenant] == (host_count_r[tenant] < CAP_W'(HOST_CAP)));
  end
  a_job_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) job_count_r <= CAP_W'(JOB_CAP));
  a_answer_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_upd_answer |-> upd_count_r[i_upd_answer_tenant] != '0);
  a_commit_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_commit_answer |-> hold_r == HOLD_COMMITTED);

endmodule
