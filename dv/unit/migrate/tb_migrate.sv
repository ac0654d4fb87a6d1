// Unit testbench of the migration engine with models of its neighbours
module tb_migrate;
  import imc_pkg::*;
  import tb_migrate_model_pkg::*;

  localparam int WATCHDOG_CYCLES = 300000;
  localparam longint DATA_PTR_BASE = 64'h2800_1000 >> 6;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int errors = 0;
  int ready_pct = 70;

  always #5 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $error("watchdog: no finish after %0d cycles", WATCHDOG_CYCLES);
      $finish;
    end
  end

  function automatic void fail(input string msg);
    errors++;
    $error("%0d: %s", cycle, msg);
  endfunction

  function automatic bit chance(input int pct);
    return ($urandom % 100) < pct;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Device under test
  logic                             park_valid;
  logic                             park_ready;
  park_req_t                        park;
  logic                             done_valid;
  logic                             done_ready;
  req_done_t                        done;
  logic                             hold_req_valid;
  logic                             hold_req_ready;
  hold_req_t                        hold_req;
  logic           [   NUM_JOBS-1:0] hold_granted;
  logic           [   NUM_JOBS-1:0] hold_waiting;
  logic           [   NUM_JOBS-1:0] hold_release;
  logic                             wbuf_rd_valid;
  logic                             wbuf_rd_ready;
  logic           [   TENANT_W-1:0] wbuf_rd_tenant;
  logic           [      BUF_W-1:0] wbuf_rd_idx;
  logic                             wbuf_rsp_valid;
  logic           [     DATA_W-1:0] wbuf_rsp_data;
  logic           [     STRB_W-1:0] wbuf_rsp_mask;
  logic                             rbuf_wr_valid;
  logic                             rbuf_wr_ready;
  logic           [   TENANT_W-1:0] rbuf_wr_tenant;
  logic           [      BUF_W-1:0] rbuf_wr_idx;
  logic           [     DATA_W-1:0] rbuf_wr_data;
  logic                             lookup_valid;
  logic                             lookup_ready;
  job_lookup_t                      lookup;
  logic                             entry_valid;
  job_entry_t                       entry;
  logic                             upd_valid;
  logic                             upd_ready;
  entry_upd_t                       upd;
  logic                             upd_rsp_valid;
  entry_upd_rsp_t                   upd_rsp;
  // The allocator's image flag, set while the control block may hold a valid image. A close
  // request clears it with an ok answer, held back while close_hold is set. With close_err the
  // allocator is fenced with the flag set: a close is answered err and nothing clears the flag.
  bit                               image_flag = 0;
  bit                               close_hold = 0;
  bit                               close_err = 0;
  int                               close_requests = 0;
  logic                             alloc_valid;
  logic                             alloc_ready;
  alloc_req_t                       alloc;
  logic                             alloc_rsp_valid;
  alloc_rsp_t                       alloc_rsp;
  logic                             free_valid;
  logic                             free_ready;
  free_req_t                        free_req;
  logic                             resv_valid;
  logic                             resv_ready;
  resv_req_t                        resv;
  logic                             resv_rsp_valid;
  logic                             resv_rsp_ok;
  logic           [      JOB_W-1:0] resv_rsp_job;
  logic                             resv_end_valid;
  logic           [      JOB_W-1:0] resv_end_job;
  logic                             mem_rd_valid;
  logic                             mem_rd_ready;
  mem_req_t                         mem_rd;
  logic                             mem_rdata_valid;
  mem_rdata_t                       mem_rdata;
  logic                             mem_wr_valid;
  logic                             mem_wr_ready;
  mem_req_t                         mem_wr;
  logic                             mem_wdata_valid;
  logic                             mem_wdata_ready;
  mem_wdata_t                       mem_wdata;
  logic                             mem_b_valid;
  mem_bresp_t                       mem_b;
  logic                             pause;
  logic                             idle;
  logic                             mig_err;
  logic                             mark_valid = 1'b0;
  logic           [      HPN_W-1:0] mark_hpn = '0;
  logic                             epoch_cmd = 1'b0;
  logic                             bits_unknown = 1'b0;
  logic           [NUM_TENANTS-1:0] scan_tenant_en = '0;
  logic [NUM_TENANTS-1:0][HPN_W-1:0] scan_part_base = '0;
  logic [NUM_TENANTS-1:0][HPN_W-1:0] scan_part_limit = '0;
  logic [NUM_TENANTS-1:0][15:0]     demote_tokens = '0;
  logic [NUM_TENANTS-1:0][15:0]     tokens_left;
  logic                             epoch_started;
  logic                             epoch_skipped;
  logic                             scan_busy;
  logic                             demote_valid;
  logic                             demote_ready;
  demote_req_t                      demote;
  logic [NUM_TENANTS-1:0][1:0]      cnt_promotions;
  logic [NUM_TENANTS-1:0][1:0]      cnt_promo_skipped;
  logic [NUM_TENANTS-1:0][1:0]      cnt_demotions;
  logic [NUM_TENANTS-1:0][1:0]      cnt_demo_abandoned;
  logic [NUM_TENANTS-1:0][1:0]      cnt_relayouts;
  logic [NUM_TENANTS-1:0][1:0]      cnt_job_errors;
  logic           [NUM_TENANTS-1:0] cnt_cold_line_rd;
  logic           [NUM_TENANTS-1:0] cnt_err_memory;
  logic           [NUM_TENANTS-1:0] cnt_err_space;
  logic                             release_cmd = 1'b0;
  logic                             release_refuse = 1'b0;
  logic           [   TENANT_W-1:0] release_tenant = '0;
  logic           [      HPN_W-1:0] release_first = '0;
  logic           [      HPN_W-1:0] release_limit = '0;
  logic                             release_busy;
  logic                             release_done;
  logic                             release_err;
  logic           [      HPN_W-1:0] release_next;
  logic                             release_irq;
  logic           [NUM_TENANTS-1:0] cnt_released;

  imc_migrate u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_park_valid     (park_valid),
      .o_park_ready     (park_ready),
      .i_park           (park),
      .i_demote_valid   (demote_valid),
      .o_demote_ready   (demote_ready),
      .i_demote         (demote),
      .o_done_valid     (done_valid),
      .i_done_ready     (done_ready),
      .o_done           (done),
      .o_hold_req_valid (hold_req_valid),
      .i_hold_req_ready (hold_req_ready),
      .o_hold_req       (hold_req),
      .i_hold_granted   (hold_granted),
      .i_hold_waiting   (hold_waiting),
      .o_hold_release   (hold_release),
      .o_wbuf_rd_valid  (wbuf_rd_valid),
      .i_wbuf_rd_ready  (wbuf_rd_ready),
      .o_wbuf_rd_tenant (wbuf_rd_tenant),
      .o_wbuf_rd_idx    (wbuf_rd_idx),
      .i_wbuf_rsp_valid (wbuf_rsp_valid),
      .i_wbuf_rsp_data  (wbuf_rsp_data),
      .i_wbuf_rsp_mask  (wbuf_rsp_mask),
      .o_rbuf_wr_valid  (rbuf_wr_valid),
      .i_rbuf_wr_ready  (rbuf_wr_ready),
      .o_rbuf_wr_tenant (rbuf_wr_tenant),
      .o_rbuf_wr_idx    (rbuf_wr_idx),
      .o_rbuf_wr_data   (rbuf_wr_data),
      .i_mark_valid     (mark_valid),
      .i_mark_hpn       (mark_hpn),
      .i_epoch_cycles   ('0),
      .i_epoch_cmd      (epoch_cmd),
      .i_bits_unknown   (bits_unknown),
      .i_bits_restore   (bits_unknown),
      .i_tenant_en      (scan_tenant_en),
      .i_part_base      (scan_part_base),
      .i_part_limit     (scan_part_limit),
      .i_demote_tokens  (demote_tokens),
      .o_tokens_left    (tokens_left),
      .o_epoch_started  (epoch_started),
      .o_epoch_skipped  (epoch_skipped),
      .o_scan_busy      (scan_busy),
      .i_release_cmd    (release_cmd),
      .i_release_refuse (release_refuse),
      .i_release_tenant (release_tenant),
      .i_release_first  (release_first),
      .i_release_limit  (release_limit),
      .o_release_busy   (release_busy),
      .o_release_done   (release_done),
      .o_release_err    (release_err),
      .o_release_next   (release_next),
      .o_release_irq    (release_irq),
      .o_cnt_released   (cnt_released),
      .o_lookup_valid   (lookup_valid),
      .i_lookup_ready   (lookup_ready),
      .o_lookup         (lookup),
      .i_entry_valid    (entry_valid),
      .i_entry          (entry),
      .o_upd_valid      (upd_valid),
      .i_upd_ready      (upd_ready),
      .o_upd            (upd),
      .i_upd_rsp_valid  (upd_rsp_valid),
      .i_upd_rsp        (upd_rsp),
      .o_alloc_valid    (alloc_valid),
      .i_alloc_ready    (alloc_ready),
      .o_alloc          (alloc),
      .i_alloc_rsp_valid(alloc_rsp_valid),
      .i_alloc_rsp      (alloc_rsp),
      .i_image_flag     (image_flag),
      .o_free_valid     (free_valid),
      .i_free_ready     (free_ready),
      .o_free           (free_req),
      .o_resv_valid     (resv_valid),
      .i_resv_ready     (resv_ready),
      .o_resv           (resv),
      .i_resv_rsp_valid (resv_rsp_valid),
      .i_resv_rsp_ok    (resv_rsp_ok),
      .i_resv_rsp_job   (resv_rsp_job),
      .o_resv_end_valid (resv_end_valid),
      .o_resv_end_job   (resv_end_job),
      .o_mem_rd_valid   (mem_rd_valid),
      .i_mem_rd_ready   (mem_rd_ready),
      .o_mem_rd         (mem_rd),
      .i_mem_rdata_valid(mem_rdata_valid),
      .i_mem_rdata      (mem_rdata),
      .o_mem_wr_valid   (mem_wr_valid),
      .i_mem_wr_ready   (mem_wr_ready),
      .o_mem_wr         (mem_wr),
      .o_mem_wdata_valid(mem_wdata_valid),
      .i_mem_wdata_ready(mem_wdata_ready),
      .o_mem_wdata      (mem_wdata),
      .i_mem_b_valid    (mem_b_valid),
      .i_mem_b          (mem_b),
      .i_pause          (pause),
      .o_idle           (idle),
      .o_mig_err        (mig_err),
      .o_cnt_promotions    (cnt_promotions),
      .o_cnt_promo_skipped (cnt_promo_skipped),
      .o_cnt_demotions     (cnt_demotions),
      .o_cnt_demo_abandoned(cnt_demo_abandoned),
      .o_cnt_relayouts     (cnt_relayouts),
      .o_cnt_job_errors    (cnt_job_errors),
      .o_cnt_cold_line_rd  (cnt_cold_line_rd),
      .o_cnt_err_memory    (cnt_err_memory),
      .o_cnt_err_space     (cnt_err_space)
  );

  // Read buffer: every write is recorded, and a read that completes with OKAY must find all
  // its lines written with the page content it was parked against
  line_t rbuf_data[NUM_TENANTS][BUF_LINES];
  bit rbuf_written[NUM_TENANTS][BUF_LINES];
  int rbuf_next[NUM_TENANTS];
  int cold_lines_written = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      rbuf_wr_ready <= 1'b0;
    end else begin
      if (rbuf_wr_valid && rbuf_wr_ready) begin
        if (rbuf_written[rbuf_wr_tenant][rbuf_wr_idx]) fail("read buffer line written twice");
        rbuf_data[rbuf_wr_tenant][rbuf_wr_idx] = rbuf_wr_data;
        rbuf_written[rbuf_wr_tenant][rbuf_wr_idx] = 1;
        cold_lines_written++;
      end
      rbuf_wr_ready <= chance(ready_pct);
    end
  end

  // Every request holds valid and payload until it is taken
  typedef struct packed {
    logic hold;
    hold_req_t hold_req;
    logic wbuf;
    logic [TENANT_W+BUF_W-1:0] wbuf_req;
    logic lookup;
    job_lookup_t lookup_req;
    logic upd;
    entry_upd_t upd_req;
    logic alloc;
    alloc_req_t alloc_req;
    logic free;
    free_req_t free_req;
    logic resv;
    resv_req_t resv_req;
    logic rd;
    mem_req_t rd_req;
    logic wr;
    mem_req_t wr_req;
    logic wdata;
    mem_wdata_t wdata_beat;
    logic done;
    req_done_t done_req;
    logic rbuf;
    logic [TENANT_W+BUF_W+DATA_W-1:0] rbuf_req;
  } pending_t;
  pending_t pending_r;

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_r <= '0;
    end else begin
      if (pending_r.hold && (!hold_req_valid || hold_req != pending_r.hold_req))
        fail("hold request dropped");
      if (pending_r.wbuf && (!wbuf_rd_valid || {wbuf_rd_tenant, wbuf_rd_idx} != pending_r.wbuf_req))
        fail("write buffer read dropped");
      // A scanner lookup may give way to a buffer's, which is then held
      if (pending_r.lookup && (!lookup_valid || lookup != pending_r.lookup_req) &&
          !(pending_r.lookup_req.job[LOOKUP_ID_W-1] && lookup_valid &&
            !lookup.job[LOOKUP_ID_W-1]))
        fail("lookup dropped");
      if (pending_r.upd && (!upd_valid || upd != pending_r.upd_req)) fail("update dropped");
      if (pending_r.alloc && (!alloc_valid || alloc != pending_r.alloc_req))
        fail("allocation dropped");
      if (pending_r.free && (!free_valid || free_req != pending_r.free_req)) fail("free dropped");
      if (pending_r.resv && (!resv_valid || resv != pending_r.resv_req))
        fail("reservation dropped");
      if (pending_r.rd && (!mem_rd_valid || mem_rd != pending_r.rd_req))
        fail("memory read dropped");
      if (pending_r.wr && (!mem_wr_valid || mem_wr != pending_r.wr_req))
        fail("memory write dropped");
      if (pending_r.wdata && (!mem_wdata_valid || mem_wdata != pending_r.wdata_beat))
        fail("write beat dropped");
      if (pending_r.done && (!done_valid || done != pending_r.done_req)) fail("completion dropped");
      if (pending_r.rbuf && (!rbuf_wr_valid ||
          {rbuf_wr_tenant, rbuf_wr_idx, rbuf_wr_data} != pending_r.rbuf_req))
        fail("read buffer write dropped");
      pending_r <= '{
          hold_req_valid && !hold_req_ready,
          hold_req,
          wbuf_rd_valid && !wbuf_rd_ready,
          {wbuf_rd_tenant, wbuf_rd_idx},
          lookup_valid && !lookup_ready,
          lookup,
          upd_valid && !upd_ready,
          upd,
          alloc_valid && !alloc_ready,
          alloc,
          free_valid && !free_ready,
          free_req,
          resv_valid && !resv_ready,
          resv,
          mem_rd_valid && !mem_rd_ready,
          mem_rd,
          mem_wr_valid && !mem_wr_ready,
          mem_wr,
          mem_wdata_valid && !mem_wdata_ready,
          mem_wdata,
          done_valid && !done_ready,
          done,
          rbuf_wr_valid && !rbuf_wr_ready,
          {rbuf_wr_tenant, rbuf_wr_idx, rbuf_wr_data}
      };
    end
  end

  // Nothing is offered or taken while the unit is in reset
  int reset_age = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      reset_age = 0;
    end else begin
      reset_age++;
      if (reset_age >= 2 && (park_ready || hold_req_valid || hold_release != '0 || wbuf_rd_valid ||
          lookup_valid || upd_valid || alloc_valid || free_valid || resv_valid ||
          resv_end_valid || mem_rd_valid || mem_wr_valid || mem_wdata_valid || done_valid ||
          rbuf_wr_valid || demote_ready)) begin
        fail("a handshake signal is asserted during reset");
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Counters and error pulses
  int relayouts[NUM_TENANTS];
  int promotions[NUM_TENANTS];
  int promo_skipped[NUM_TENANTS];
  int demotions[NUM_TENANTS];
  int demo_abandoned[NUM_TENANTS];
  int job_errors[NUM_TENANTS];
  int cold_line_rd[NUM_TENANTS];
  int err_memory[NUM_TENANTS];
  int err_space[NUM_TENANTS];
  int mig_errs = 0;
  int released[NUM_TENANTS];
  int release_irqs = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int t = 0; t < NUM_TENANTS; t++) released[t] += int'(cnt_released[t]);
      release_irqs += int'(release_irq);
      for (int t = 0; t < NUM_TENANTS; t++) begin
        relayouts[t] += int'(cnt_relayouts[t]);
        promotions[t] += int'(cnt_promotions[t]);
        promo_skipped[t] += int'(cnt_promo_skipped[t]);
        demotions[t] += int'(cnt_demotions[t]);
        demo_abandoned[t] += int'(cnt_demo_abandoned[t]);
        job_errors[t] += int'(cnt_job_errors[t]);
        cold_line_rd[t] += int'(cnt_cold_line_rd[t]);
        err_memory[t] += int'(cnt_err_memory[t]);
        err_space[t] += int'(cnt_err_space[t]);
      end
      mig_errs += int'(mig_err);
    end
  end

  // ------------------------------------------------------------------------------------------
  // Ingress model: parks, holds, write buffer and completions
  park_req_t park_q[$];
  bit hold_block = 0;
  int hold_requests[logic [HPN_W-1:0]];
  logic [HPN_W-1:0] hold_order[$];
  int holds_max = 0;
  typedef struct {
    bit valid;
    bit granted;
    logic [HPN_W-1:0] hpn;
    longint age;
  } hold_t;
  hold_t holds[NUM_JOBS];
  bit demote_pages[logic [HPN_W-1:0]];
  bit release_range_on = 0;
  logic [HPN_W-1:0] release_range_first;
  logic [HPN_W-1:0] release_range_limit;
  longint hold_seq = 0;
  line_t wbuf_data[NUM_TENANTS][BUF_LINES];
  logic [STRB_W-1:0] wbuf_mask[NUM_TENANTS][BUF_LINES];
  typedef struct {
    int tenant;
    int idx;
    longint due;
  } wbuf_read_t;
  wbuf_read_t wbuf_q[$];
  axi_resp_e done_resp[int];
  longint done_cycle[int];
  logic [HPN_W-1:0] park_hpn[int];
  typedef struct {
    int tenant;
    int base;
    int count;
    line_t expected[$];
  } read_park_t;
  read_park_t reads[int];

  demote_req_t demote_q[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      demote_valid <= 1'b0;
    end else if (!demote_valid || demote_ready) begin
      if (demote_q.size() > 0) begin
        demote       <= demote_q.pop_front();
        demote_valid <= 1'b1;
      end else begin
        demote_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      park_valid <= 1'b0;
    end else if (!park_valid || park_ready) begin
      if (park_q.size() > 0) begin
        park       <= park_q.pop_front();
        park_valid <= 1'b1;
      end else begin
        park_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_req_ready <= 1'b0;
      hold_granted   <= '0;
      foreach (holds[j]) holds[j] = '{0, 0, '0, 0};
    end else begin
      int active;
      if (hold_req_valid && hold_req_ready) begin
        if (holds[hold_req.job].valid) fail("hold requested by a buffer that holds one");
        holds[hold_req.job] = '{1, 0, hold_req.hpn, hold_seq++};
        hold_order.push_back(hold_req.hpn);
        if (hold_requests.exists(hold_req.hpn)) hold_requests[hold_req.hpn]++;
        else hold_requests[hold_req.hpn] = 1;
      end
      for (int j = 0; j < NUM_JOBS; j++) begin
        if (hold_release[j]) begin
          if (!holds[j].granted) fail($sformatf("release of buffer %0d without a grant", j));
          holds[j] = '{0, 0, '0, 0};
        end
      end
      for (int j = 0; j < NUM_JOBS; j++) begin
        if (holds[j].valid && !holds[j].granted && !hold_block && chance(30)) begin
          bit ok;
          ok = 1;
          for (int k = 0; k < NUM_JOBS; k++) begin
            if (k != j && holds[k].valid && holds[k].hpn == holds[j].hpn &&
                (holds[k].granted || holds[k].age < holds[j].age))
              ok = 0;
          end
          if (ok) holds[j].granted = 1;
        end
      end
      active = 0;
      for (int j = 0; j < NUM_JOBS; j++) begin
        hold_granted[j] <= holds[j].granted;
        active += int'(holds[j].valid);
      end
      if (holds[0].valid && holds[1].valid && holds[0].hpn != holds[1].hpn &&
          demote_pages.exists(holds[0].hpn) && demote_pages.exists(holds[1].hpn)) begin
        fail("both buffers hold a demotion");
      end
      if (holds[0].valid && holds[1].valid && release_range_on &&
          holds[0].hpn >= release_range_first && holds[0].hpn < release_range_limit &&
          holds[1].hpn >= release_range_first && holds[1].hpn < release_range_limit &&
          holds[0].hpn != holds[1].hpn) begin
        fail("both buffers hold a page release");
      end
      if (active > holds_max) holds_max = active;
      hold_req_ready <= chance(ready_pct);
    end
  end

  // Holds see a waiting request while a park of their page is open, or on demand
  int open_parks[logic [HPN_W-1:0]];
  bit waiting_forced = 0;
  logic [HPN_W-1:0] waiting_hpn;

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_waiting <= '0;
    end else begin
      for (int j = 0; j < NUM_JOBS; j++) begin
        hold_waiting[j] <= holds[j].valid &&
            ((waiting_forced && holds[j].hpn == waiting_hpn) ||
             (open_parks.exists(holds[j].hpn) && open_parks[holds[j].hpn] > 0));
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wbuf_rd_ready  <= 1'b0;
      wbuf_rsp_valid <= 1'b0;
      wbuf_q.delete();
    end else begin
      wbuf_rsp_valid <= 1'b0;
      if (wbuf_rd_valid && wbuf_rd_ready) begin
        wbuf_q.push_back('{int'(wbuf_rd_tenant), int'(wbuf_rd_idx), cycle + 2 + $urandom % 3});
      end
      if (wbuf_q.size() > 0 && wbuf_q[0].due <= cycle) begin
        wbuf_read_t head;
        head = wbuf_q.pop_front();
        wbuf_rsp_valid <= 1'b1;
        wbuf_rsp_data  <= wbuf_data[head.tenant][head.idx];
        wbuf_rsp_mask  <= wbuf_mask[head.tenant][head.idx];
      end
      wbuf_rd_ready <= chance(ready_pct);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      done_ready <= 1'b0;
    end else begin
      if (done_valid && done_ready) begin
        int tag;
        tag = int'(done.tag);
        if (done.replay) fail($sformatf("tag %0d completed with replay", done.tag));
        if (done_resp.exists(tag)) fail($sformatf("tag %0d completed twice", done.tag));
        done_resp[tag] = done.resp;
        done_cycle[tag] = cycle;
        if (park_hpn.exists(tag)) begin
          open_parks[park_hpn[tag]]--;
          park_hpn.delete(tag);
        end
        if (reads.exists(tag) && done.resp == RESP_OKAY) begin
          for (int k = 0; k < reads[tag].count; k++) begin
            int idx;
            idx = (reads[tag].base + k) % BUF_LINES;
            if (!rbuf_written[reads[tag].tenant][idx]) begin
              fail($sformatf("read tag %0d completed before its line %0d was written", tag, k));
            end else if (rbuf_data[reads[tag].tenant][idx] !== reads[tag].expected[k]) begin
              fail($sformatf("read tag %0d: line %0d answered with %h, expected %h", tag, k,
                             rbuf_data[reads[tag].tenant][idx][127:0], reads[tag].expected[k][127:0]));
            end
          end
        end
      end
      done_ready <= chance(ready_pct);
    end
  end

  // ------------------------------------------------------------------------------------------
  // DRAM model: sparse, reorders bursts, delays B, injects errors
  line_t dram[longint];
  bit read_err_armed = 0;
  bit write_err_armed = 0;
  typedef struct {
    longint line;
    int beats;
    int beat;
    logic [MEM_CTX_W-1:0] ctx;
    longint due;
    bit err;
  } burst_t;
  burst_t rd_q[$];
  longint read_log[$];
  burst_t aw_q[$];
  burst_t b_q [$];

  function automatic line_t dram_read(input longint line);
    if (dram.exists(line)) return dram[line];
    return {16{32'(line) ^ 32'hdead_beef}};
  endfunction

  function automatic void check_bg(input mem_req_t req, input string what,
                                   input logic [TENANT_W-1:0] tenant_expected);
    if (req.mclass != CLASS_MIGR || !req.bg) fail({what, " without class MIGR and bg"});
    if (req.len >= MEM_LEN_W'(BG_BURST_MAX)) fail({what, " longer than 16 beats"});
    if (req.addr[5:0] != '0) fail({what, " not 64 B aligned"});
    if (req.tenant != tenant_expected) fail({what, " of the wrong tenant"});
  endfunction

  // A job's tenant, by buffer, as seen at its hold request
  logic [TENANT_W-1:0] job_tenant[NUM_JOBS];
  always @(posedge clk) begin
    if (rst_n && hold_req_valid && hold_req_ready) job_tenant[hold_req.job] = hold_req.tenant;
  end

  // True if a read or write in flight touches [first, first + lines)
  function automatic bit dram_busy(input longint first, input int lines);
    foreach (rd_q[k])
    if (rd_q[k].line < first + lines && first < rd_q[k].line + rd_q[k].beats) return 1;
    foreach (aw_q[k])
    if (aw_q[k].line < first + lines && first < aw_q[k].line + aw_q[k].beats) return 1;
    foreach (b_q[k])
    if (b_q[k].line < first + lines && first < b_q[k].line + b_q[k].beats) return 1;
    return 0;
  endfunction

  function automatic int writes_in_flight(input int job);
    int n;
    n = 0;
    foreach (aw_q[k]) n += int'(aw_q[k].ctx[MEM_CTX_W-1] == 1'(job));
    foreach (b_q[k]) n += int'(b_q[k].ctx[MEM_CTX_W-1] == 1'(job));
    return n;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      mem_rd_ready    <= 1'b0;
      mem_wr_ready    <= 1'b0;
      mem_wdata_ready <= 1'b0;
      mem_rdata_valid <= 1'b0;
      mem_b_valid     <= 1'b0;
      rd_q.delete();
      aw_q.delete();
      b_q.delete();
    end else begin
      mem_rdata_valid <= 1'b0;
      mem_b_valid     <= 1'b0;
      if (mem_rd_valid && mem_rd_ready) begin
        read_log.push_back(mem_rd.addr >> 6);
        check_bg(mem_rd, "read", job_tenant[mem_rd.ctx[MEM_CTX_W-1]]);
        rd_q.push_back('{mem_rd.addr >> 6, int'(mem_rd.len) + 1, 0, mem_rd.ctx,
                       cycle + 4 + $urandom % 40, read_err_armed});
        read_err_armed = 0;
      end
      if (mem_wr_valid && mem_wr_ready) begin
        check_bg(mem_wr, "write", job_tenant[mem_wr.ctx[MEM_CTX_W-1]]);
        aw_q.push_back('{mem_wr.addr >> 6, int'(mem_wr.len) + 1, 0, mem_wr.ctx, 0, write_err_armed
                       });
        write_err_armed = 0;
      end
      if (mem_wdata_valid && mem_wdata_ready) begin
        if (aw_q.size() == 0) begin
          fail("W beat without AW");
        end else begin
          longint line;
          line_t  old;
          line = aw_q[0].line + aw_q[0].beat;
          old  = dram_read(line);
          for (int b = 0; b < STRB_W; b++) begin
            if (mem_wdata.strb[b]) old[8*b+:8] = mem_wdata.data[8*b+:8];
          end
          dram[line] = old;
          aw_q[0].beat++;
          if (mem_wdata.last != (aw_q[0].beat == aw_q[0].beats)) fail("WLAST mismatch");
          if (aw_q[0].beat == aw_q[0].beats) begin
            burst_t head;
            head = aw_q.pop_front();
            head.due = cycle + 2 + $urandom % 60;
            b_q.push_back(head);
          end
        end
      end
      begin
        int ready[$];
        ready.delete();
        foreach (rd_q[k]) if (rd_q[k].due <= cycle) ready.push_back(k);
        if (ready.size() > 0) begin
          int k;
          k = ready[$urandom%ready.size()];
          mem_rdata_valid <= 1'b1;
          mem_rdata.ctx   <= rd_q[k].ctx;
          mem_rdata.beat  <= MEM_LEN_W'(rd_q[k].beat);
          mem_rdata.last  <= (rd_q[k].beat + 1 == rd_q[k].beats);
          mem_rdata.resp  <= rd_q[k].err ? RESP_SLVERR : RESP_OKAY;
          mem_rdata.data  <= dram_read(rd_q[k].line + rd_q[k].beat);
          rd_q[k].beat++;
          if (rd_q[k].beat == rd_q[k].beats) rd_q.delete(k);
        end
      end
      begin
        int ready[$];
        ready.delete();
        foreach (b_q[k]) if (b_q[k].due <= cycle) ready.push_back(k);
        if (ready.size() > 0) begin
          int k;
          k = ready[$urandom%ready.size()];
          mem_b_valid <= 1'b1;
          mem_b.ctx   <= b_q[k].ctx;
          mem_b.resp  <= b_q[k].err ? RESP_SLVERR : RESP_OKAY;
          b_q.delete(k);
        end
      end
      mem_rd_ready    <= chance(ready_pct);
      mem_wr_ready    <= chance(ready_pct);
      mem_wdata_ready <= chance(ready_pct);
    end
  end

  // ------------------------------------------------------------------------------------------
  // Translation model
  entry_t entries[logic [HPN_W-1:0]];
  bit lookup_err_armed = 0;
  bit commit_err_armed = 0;
  typedef struct {
    job_entry_t answer;
    longint due;
  } lookup_answer_t;
  typedef struct {
    entry_upd_rsp_t answer;
    longint due;
  } upd_answer_t;
  lookup_answer_t lookup_q[$];
  upd_answer_t upd_q[$];
  longint commit_cycle[logic [HPN_W-1:0]];
  int scan_lookups = 0;

  function automatic entry_t entry_of(input logic [HPN_W-1:0] hpn);
    if (entries.exists(hpn)) return entries[hpn];
    return '0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      lookup_ready  <= 1'b0;
      upd_ready     <= 1'b0;
      entry_valid   <= 1'b0;
      upd_rsp_valid <= 1'b0;
      lookup_q.delete();
      upd_q.delete();
    end else begin
      entry_valid   <= 1'b0;
      upd_rsp_valid <= 1'b0;
      if (lookup_valid && lookup_ready) begin
        job_entry_t answer;
        if (lookup.job[LOOKUP_ID_W-1]) begin
          if (!lookup.noalloc) fail("scanner lookup that allocates");
          scan_lookups++;
        end else begin
          if (lookup.noalloc) fail("job lookup with noalloc");
          if (!holds[lookup.job].granted || holds[lookup.job].hpn != lookup.hpn) begin
            fail("lookup outside the job's hold");
          end
        end
        answer.job = lookup.job;
        answer.hit = 1'b1;
        answer.err = lookup_err_armed && !lookup.job[LOOKUP_ID_W-1];
        answer.entry = entry_of(lookup.hpn);
        if (!lookup.job[LOOKUP_ID_W-1]) lookup_err_armed = 0;
        lookup_q.push_back('{answer, cycle + 2 + $urandom % 6});
      end
      if (upd_valid && upd_ready) begin
        entry_upd_rsp_t answer;
        int job;
        job = int'(upd.tag);
        if (upd.op != UPD_WRITE_ENTRY) fail("job update is not a whole-entry write");
        if (!holds[job].granted || holds[job].hpn != upd.hpn) fail("commit outside the hold");
        if (writes_in_flight(job) != 0) fail("commit before every write has its B");
        begin
          longint old_chunks[$];
          longint new_chunks[$];
          old_chunks.delete();
          new_chunks.delete();
          entry_chunks(entry_of(upd.hpn), old_chunks);
          entry_chunks(upd.entry, new_chunks);
          if (image_flag && (old_chunks.size() != 0 || new_chunks.size() != 0)) begin
            fail($sformatf("commit of page %h that moves chunks while the control block may hold a valid image", upd.hpn));
          end
        end
        answer     = '0;
        answer.tag = upd.tag;
        answer.err = commit_err_armed;
        if (!commit_err_armed) begin
          entries[upd.hpn] = upd.entry;
          commit_cycle[upd.hpn] = cycle;
        end
        commit_err_armed = 0;
        upd_q.push_back('{answer, cycle + 2 + $urandom % 4});
      end
      if (lookup_q.size() > 0 && lookup_q[0].due <= cycle) begin
        lookup_answer_t head;
        head = lookup_q.pop_front();
        entry_valid <= 1'b1;
        entry       <= head.answer;
      end
      if (upd_q.size() > 0 && upd_q[0].due <= cycle) begin
        upd_answer_t head;
        head = upd_q.pop_front();
        upd_rsp_valid <= 1'b1;
        upd_rsp       <= head.answer;
      end
      lookup_ready <= chance(ready_pct);
      upd_ready    <= chance(ready_pct);
    end
  end

  // ------------------------------------------------------------------------------------------
  // Allocator model: bump allocation, usage, quota reservations
  typedef struct {
    int cclass;
    int tenant;
  } chunk_t;
  chunk_t live[longint];
  longint next_ptr = DATA_PTR_BASE;
  longint usage[NUM_TENANTS];
  longint quota[NUM_TENANTS];
  longint reserved[NUM_JOBS];
  bit reserved_valid[NUM_JOBS];
  int reserved_tenant[NUM_JOBS];
  bit alloc_fail = 0;
  bit alloc_err = 0;
  typedef struct {
    alloc_rsp_t answer;
    bit close;
    longint due;
  } alloc_answer_t;
  typedef struct {
    bit ok;
    logic [JOB_W-1:0] job;
    longint due;
  } resv_answer_t;
  alloc_answer_t alloc_q[$];
  resv_answer_t  resv_q [$];
  int resv_requests = 0;

  function automatic longint take_chunk(input int cclass, input int tenant);
    longint size;
    longint ptr;
    size = 64'd1 << cclass;
    ptr = (next_ptr + size - 1) / size * size;
    next_ptr = ptr + size;
    live[ptr] = '{cclass, tenant};
    usage[tenant] += 64 << cclass;
    return ptr;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_ready     <= 1'b0;
      free_ready      <= 1'b0;
      resv_ready      <= 1'b0;
      alloc_rsp_valid <= 1'b0;
      resv_rsp_valid  <= 1'b0;
      alloc_q.delete();
      resv_q.delete();
    end else begin
      alloc_rsp_valid <= 1'b0;
      resv_rsp_valid  <= 1'b0;
      if (alloc_valid && alloc_ready && alloc.close) begin
        alloc_rsp_t answer;
        answer     = '0;
        answer.job = alloc.job;
        if (!holds[alloc.job].granted) fail("close request outside the job's hold");
        if (close_err && image_flag) answer.err = 1'b1;
        else answer.ok = 1'b1;
        close_requests++;
        alloc_q.push_back('{answer, 1'b1, cycle + 2 + $urandom % 5});
      end else if (alloc_valid && alloc_ready) begin
        alloc_rsp_t answer;
        answer     = '0;
        answer.job = alloc.job;
        if (!reserved_valid[alloc.job]) fail("allocation without a reservation");
        if (!close_err) image_flag = 0;
        if (alloc_err) begin
          answer.err = 1'b1;
        end else if (!alloc_fail) begin
          answer.ok  = 1'b1;
          answer.ptr = CHUNK_PTR_W'(take_chunk(int'(alloc.cclass), int'(alloc.tenant)));
        end
        alloc_q.push_back('{answer, 1'b0, cycle + 2 + $urandom % 5});
      end
      if (free_valid && free_ready) begin
        longint ptr;
        ptr = longint'(free_req.ptr);
        if (!close_err) image_flag = 0;
        if (!live.exists(ptr)) begin
          fail($sformatf("free of chunk %0h that is not allocated", ptr));
        end else begin
          if (live[ptr].cclass != int'(free_req.cclass)) fail("free with the wrong class");
          if (live[ptr].tenant != int'(free_req.tenant)) fail("free with the wrong tenant");
          if (dram_busy(ptr, 1 << live[ptr].cclass))
            fail("free while an access to it is in flight");
          usage[live[ptr].tenant] -= 64 << live[ptr].cclass;
          live.delete(ptr);
        end
      end
      if (resv_valid && resv_ready) begin
        longint total;
        bit ok;
        resv_requests++;
        if (reserved_valid[resv.job]) fail("second reservation of a job");
        total = usage[resv.tenant] + longint'(resv.alloc_bytes);
        for (int j = 0; j < NUM_JOBS; j++) begin
          if (reserved_valid[j] && reserved_tenant[j] == int'(resv.tenant)) total += reserved[j];
        end
        ok = (quota[resv.tenant] == 0) || (resv.alloc_bytes == '0) || (total <= quota[resv.tenant]);
        if (ok) begin
          reserved_valid[resv.job]  = 1;
          reserved[resv.job]        = longint'(resv.alloc_bytes);
          reserved_tenant[resv.job] = int'(resv.tenant);
        end
        resv_q.push_back('{ok, resv.job, cycle + 3});
      end
      if (resv_end_valid) begin
        if (!reserved_valid[resv_end_job]) fail("end of a reservation that was not granted");
        reserved_valid[resv_end_job] = 0;
      end
      if (alloc_q.size() > 0 && alloc_q[0].due <= cycle && !(alloc_q[0].close && close_hold)) begin
        alloc_answer_t head;
        head = alloc_q.pop_front();
        alloc_rsp_valid <= 1'b1;
        alloc_rsp       <= head.answer;
        if (head.close && head.answer.ok) image_flag = 0;
      end
      if (resv_q.size() > 0 && resv_q[0].due <= cycle) begin
        resv_answer_t head;
        head = resv_q.pop_front();
        resv_rsp_valid <= 1'b1;
        resv_rsp_ok    <= head.ok;
        resv_rsp_job   <= head.job;
      end
      alloc_ready <= chance(ready_pct);
      free_ready  <= chance(ready_pct);
      resv_ready  <= chance(ready_pct);
    end
  end

  // ------------------------------------------------------------------------------------------
  // Page helpers
  line_t model_lines[longint];

  function automatic void set_model(input logic [HPN_W-1:0] hpn, input page_t page);
    for (int i = 0; i < 64; i++) model_lines[longint'(hpn)*64+i] = page[i];
  endfunction

  function automatic line_t model_line(input logic [HPN_W-1:0] hpn, input int i);
    return model_lines[longint'(hpn)*64+i];
  endfunction

  function automatic void get_model(input logic [HPN_W-1:0] hpn, output page_t page);
    for (int i = 0; i < 64; i++) page[i] = model_line(hpn, i);
  endfunction
  int next_tag = 0;
  int wbuf_next[NUM_TENANTS];

  function automatic line_t random_line();
    line_t line;
    for (int j = 0; j < 16; j++) line[32*j+:32] = $urandom;
    return line;
  endfunction

  function automatic line_t rep8_line();
    logic [63:0] word;
    word = {$urandom, $urandom};
    return {8{word}};
  endfunction

  function automatic line_t b8d1_line();
    line_t line;
    logic [63:0] base;
    base = {$urandom, $urandom};
    for (int j = 0; j < 8; j++) line[64*j+:64] = base + 64'(j * 5);
    return line;
  endfunction

  // Fits 32 B through B4D1, never 16 B
  function automatic line_t b4d1_line();
    line_t line;
    logic [31:0] base;
    base = $urandom | 32'h0001_0000;
    for (int j = 0; j < 16; j++) line[32*j+:32] = base + 32'(j * 7);
    return line;
  endfunction

  // Store a page as the chooser lays it out, with a chunk from the allocator model
  task automatic store_page(input logic [HPN_W-1:0] hpn, input int tenant, input page_t page);
    entry_t e;
    int size;
    longint ptr;
    e = choose(page, TENANT_W'(tenant));
    set_model(hpn, page);
    if (e.ptype == PAGE_ZERO) begin
      entries[hpn] = '0;
      return;
    end
    ptr = take_chunk(int'(e.layout.hot.chunk_class), tenant);
    e.layout.hot.chunk_ptr = CHUNK_PTR_W'(ptr);
    size = slot_size_bytes(e.layout.hot.slot_size);
    for (int i = 0; i < 64; i++) begin
      bit is_exc;
      is_exc = 0;
      for (int k = 0; k < int'(e.layout.hot.exc_count); k++) begin
        if (int'(e.layout.hot.exc_line[k]) == i) is_exc = 1;
      end
      if (page[i] != '0 && !is_exc && size != 0) begin
        longint line;
        line_t  beat;
        line = ptr + (i * size) / 64;
        beat = dram_read(line);
        if (size == 64) beat = page[i];
        else beat[8*((i*size)%64)+:8*16] = encode(page[i]) [127:0];
        if (size == 32) beat[8*((i*size)%64)+128+:128] = encode(page[i]) [255:128];
        dram[line] = beat;
      end
    end
    for (int k = 0; k < int'(e.layout.hot.exc_count); k++) begin
      dram[ptr+size+k] = page[e.layout.hot.exc_line[k]];
    end
    entries[hpn] = e;
  endtask

  // Read a page back through its entry with the testbench decoder
  function automatic void load_page(input logic [HPN_W-1:0] hpn, output page_t page,
                                    output bit bad);
    entry_t e;
    int size;
    longint ptr;
    e   = entry_of(hpn);
    bad = 0;
    for (int i = 0; i < 64; i++) page[i] = '0;
    if (e.ptype == PAGE_ZERO) begin
      if (e != '0) bad = 1;
      return;
    end
    size = slot_size_bytes(e.layout.hot.slot_size);
    ptr  = longint'(e.layout.hot.chunk_ptr);
    for (int i = 0; i < 64; i++) begin
      int exc;
      exc = -1;
      for (int k = 0; k < int'(e.layout.hot.exc_count); k++) begin
        if (int'(e.layout.hot.exc_line[k]) == i) exc = k;
      end
      if (e.zero_map[i]) begin
        page[i] = '0;
      end else if (exc >= 0) begin
        page[i] = dram_read(ptr + size + exc);
      end else if (size == 64) begin
        page[i] = dram_read(ptr + i);
      end else if (size == 0) begin
        bad = 1;
      end else begin
        line_t beat;
        logic [255:0] slot;
        bit slot_bad;
        beat = dram_read(ptr + (i * size) / 64) >> (8 * ((i * size) % 64));
        slot = beat[255:0];
        if (size == 16) slot[255:128] = '0;
        page[i] = decode(slot, size, slot_bad);
        if (slot_bad) bad = 1;
      end
    end
  endfunction

  // A page with a park is no longer counted as under demotion by the hold monitor
  function automatic void note_park(input int tag, input logic [HPN_W-1:0] hpn);
    park_hpn[tag] = hpn;
    demote_pages.delete(hpn);
    if (open_parks.exists(hpn)) open_parks[hpn]++;
    else open_parks[hpn] = 1;
  endfunction

  // Park a read of lines [first, first + count) of a COLD page
  function automatic int park_read(input logic [HPN_W-1:0] hpn, input int tenant, input int first,
                                   input int count);
    park_req_t p;
    read_park_t r;
    int tag;
    tag = next_tag;
    next_tag = (next_tag + 1) % NUM_TRACKERS;
    done_resp.delete(tag);
    p.tag        = TRK_W'(tag);
    p.tenant     = TENANT_W'(tenant);
    p.write      = 1'b0;
    p.reason     = PARK_COLD;
    p.hpn        = hpn;
    p.first_line = LINE_W'(first);
    p.last_line  = LINE_W'(first + count - 1);
    p.buf_base   = BUF_W'(rbuf_next[tenant]);
    r.tenant = tenant;
    r.base   = rbuf_next[tenant];
    r.count  = count;
    for (int k = 0; k < count; k++) begin
      r.expected.push_back(model_line(hpn, first + k));
      rbuf_written[tenant][(rbuf_next[tenant]+k)%BUF_LINES] = 0;
    end
    rbuf_next[tenant] = (rbuf_next[tenant] + count) % BUF_LINES;
    reads[tag] = r;
    note_park(tag, hpn);
    park_q.push_back(p);
    return tag;
  endfunction

  // Park a write of the given lines with byte masks, data placed in the write buffer
  function automatic int park_write(input logic [HPN_W-1:0] hpn, input int tenant, input int first,
                                    input line_t lines[$], input logic [STRB_W-1:0] masks[$]);
    park_req_t p;
    int tag;
    tag = next_tag;
    next_tag = (next_tag + 1) % NUM_TRACKERS;
    done_resp.delete(tag);
    p.tag        = TRK_W'(tag);
    p.tenant     = TENANT_W'(tenant);
    p.write      = 1'b1;
    p.reason     = (entry_of(hpn).ptype == PAGE_ZERO) ? PARK_ZERO_WR :
                   (entry_of(hpn).ptype == PAGE_COLD) ? PARK_COLD : PARK_OVERFLOW;
    p.hpn        = hpn;
    p.first_line = LINE_W'(first);
    p.last_line  = LINE_W'(first + lines.size() - 1);
    p.buf_base   = BUF_W'(wbuf_next[tenant]);
    foreach (lines[k]) begin
      wbuf_data[tenant][(wbuf_next[tenant]+k)%BUF_LINES] = lines[k];
      wbuf_mask[tenant][(wbuf_next[tenant]+k)%BUF_LINES] = masks[k];
    end
    wbuf_next[tenant] = (wbuf_next[tenant] + lines.size()) % BUF_LINES;
    reads.delete(tag);
    note_park(tag, hpn);
    park_q.push_back(p);
    return tag;
  endfunction

  // Apply a parked write to the expected page
  function automatic void expect_write(input logic [HPN_W-1:0] hpn, input int first,
                                       input line_t lines[$], input logic [STRB_W-1:0] masks[$]);
    foreach (lines[k]) begin
      line_t line;
      line = model_line(hpn, first + k);
      for (int b = 0; b < STRB_W; b++) begin
        if (masks[k][b]) line[8*b+:8] = lines[k][8*b+:8];
      end
      model_lines[longint'(hpn)*64+first+k] = line;
    end
  endfunction

  task automatic wait_done(input int tags[$]);
    foreach (tags[k]) begin
      while (!done_resp.exists(tags[k])) @(posedge clk);
    end
  endtask

  task automatic wait_idle();
    repeat (4) @(posedge clk);
    while (!idle) @(posedge clk);
    repeat (4) @(posedge clk);
  endtask

  function automatic void check_resp(input int tag, input axi_resp_e resp, input string what);
    if (done_resp[tag] != resp) begin
      fail($sformatf("%s: tag %0d answered %0d, expected %0d", what, tag, done_resp[tag], resp));
    end
  endfunction

  // The page reads back as expected, in the layout the chooser picks, on a chunk of its own
  function automatic void check_page(input logic [HPN_W-1:0] hpn, input int tenant,
                                     input string what);
    page_t page;
    page_t expected;
    bit bad;
    entry_t want;
    entry_t got;
    load_page(hpn, page, bad);
    if (bad) fail({what, ": the stored page does not decode"});
    for (int i = 0; i < 64; i++) begin
      if (page[i] !== model_line(hpn, i)) fail($sformatf("%s: line %0d differs", what, i));
    end
    get_model(hpn, expected);
    want = choose(expected, TENANT_W'(tenant));
    got = entry_of(hpn);
    want.layout.hot.chunk_ptr = got.layout.hot.chunk_ptr;
    if (got !== want) begin
      fail($sformatf("%s: entry %h, chooser gives %h", what, got, want));
    end
    if (got.ptype == PAGE_HOT) begin
      longint ptr;
      int size;
      ptr  = longint'(got.layout.hot.chunk_ptr);
      size = slot_size_bytes(got.layout.hot.slot_size);
      // Chunks are never reused here, so a slot the job did not write still holds the
      // model's fill pattern
      for (int i = 0; i < 64 && size != 0; i++) begin
        bit is_exc;
        is_exc = 0;
        for (int k = 0; k < int'(got.layout.hot.exc_count); k++) begin
          if (int'(got.layout.hot.exc_line[k]) == i) is_exc = 1;
        end
        if (got.zero_map[i] || is_exc) begin
          longint line;
          line_t  stored;
          line_t  fill;
          line   = ptr + (i * size) / 64;
          stored = dram_read(line) >> (8 * ((i * size) % 64));
          fill   = {16{32'(line) ^ 32'hdead_beef}} >> (8 * ((i * size) % 64));
          for (int b = 0; b < size; b++) begin
            if (stored[8*b+:8] != fill[8*b+:8]) begin
              fail($sformatf("%s: slot of line %0d written although it is not stored there", what, i
                   ));
              break;
            end
          end
        end
      end
      if (!live.exists(
              ptr
          ) || live[ptr].cclass != int'(got.layout.hot.chunk_class) ||
              live[ptr].tenant != tenant) begin
        fail({what, ": entry points to a chunk it does not own"});
      end
    end
  endfunction

  // Every live chunk belongs to exactly one entry, and nothing is reserved
  function automatic void check_chunks(input string what);
    int owners[longint];
    foreach (entries[hpn]) begin
      longint ptrs[$];
      entry_chunks(entries[hpn], ptrs);
      foreach (ptrs[k]) begin
        if (owners.exists(ptrs[k])) fail({what, ": a chunk has two pages"});
        owners[ptrs[k]] = 1;
        if (!live.exists(ptrs[k])) fail({what, ": a page points to a freed chunk"});
      end
    end
    foreach (live[ptr]) begin
      if (!owners.exists(ptr)) fail($sformatf("%s: chunk %0h leaked", what, ptr));
    end
    for (int j = 0; j < NUM_JOBS; j++) begin
      if (reserved_valid[j]) fail({what, ": a reservation was not ended"});
    end
  endfunction

  function automatic page_t zero_page();
    page_t page;
    for (int i = 0; i < 64; i++) page[i] = '0;
    return page;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Cold pages, built with the testbench's own LZ4 encoder
  // The byte loops run to a variable bound, so that Verilator does not unroll them into every
  // caller and the testbench compiles in reasonable time
  int block_size = 1024;

  function automatic bytes_t block_bytes(input page_t page, input int b);
    bytes_t out;
    for (int k = 0; k < block_size; k++) out.push_back(page[16*b+k/64][8*(k%64)+:8]);
    return out;
  endfunction

  function automatic bit zero_block(input page_t page, input int b);
    for (int i = 0; i < 16; i++) if (page[16*b+i] != '0) return 0;
    return 1;
  endfunction

  function automatic int beats_of(input int len);
    return (len + 63) / 64;
  endfunction

  function automatic int class_of_len(input int len);
    int beats;
    beats = beats_of(len);
    for (int c = 0; c < 7; c++) if ((1 << c) >= beats) return c;
    return 6;
  endfunction

  // Store a page as COLD. A block whose stream passes 512 B is stored raw, and force_raw
  // stores a block raw even when it compresses.
  task automatic store_cold_page(input logic [HPN_W-1:0] hpn, input int tenant, input page_t page,
                                 input bit [3:0] force_raw = '0);
    entry_t e;
    e = '0;
    e.ptype = PAGE_COLD;
    e.owner = TENANT_W'(tenant);
    for (int i = 0; i < 64; i++) e.zero_map[i] = (page[i] == '0);
    for (int b = 0; b < 4; b++) begin
      bytes_t stored;
      int len;
      longint ptr;
      if (zero_block(page, b)) continue;
      stored = lz4_encode(block_bytes(page, b));
      if (stored.size() > 512 || force_raw[b]) begin
        stored = block_bytes(page, b);
        len = 1024;
      end else begin
        len = stored.size();
      end
      ptr = take_chunk(class_of_len(len), tenant);
      for (int k = 0; k < beats_of(len); k++) dram[ptr+k] = '0;
      for (int k = 0; k < stored.size(); k++) begin
        line_t line;
        line = dram[ptr+k/64];
        line[8*(k%64)+:8] = stored[k];
        dram[ptr+k/64] = line;
      end
      e.layout.cold.block[b].ptr = CHUNK_PTR_W'(ptr);
      e.layout.cold.block[b].len = BLOCK_LEN_W'(len);
    end
    set_model(hpn, page);
    entries[hpn] = e;
  endtask

  // Decode a COLD page from the DRAM image
  function automatic void load_cold_page(input entry_t e, output page_t page, output bit bad);
    bad = 0;
    for (int i = 0; i < 64; i++) page[i] = '0;
    for (int b = 0; b < 4; b++) begin
      bytes_t stored;
      bytes_t block;
      int len;
      bit stream_bad;
      len = int'(e.layout.cold.block[b].len);
      if (len == 0) continue;
      for (int k = 0; k < len; k++) begin
        line_t line;
        line = dram_read(longint'(e.layout.cold.block[b].ptr) + k / 64);
        stored.push_back(line[8*(k%64)+:8]);
      end
      if (len == 1024) begin
        block = stored;
      end else if (len <= 512) begin
        block = lz4_decode(stored, 1024, stream_bad);
        if (stream_bad) bad = 1;
      end else begin
        bad = 1;
      end
      for (int k = 0; k < block.size() && k < 1024; k++) page[16*b+k/64][8*(k%64)+:8] = block[k];
    end
  endfunction

  // A COLD page reads back as the model, with valid lengths on chunks of its own
  function automatic void check_cold_page(input logic [HPN_W-1:0] hpn, input int tenant,
                                          input string what);
    page_t page;
    bit bad;
    entry_t e;
    e = entry_of(hpn);
    if (e.ptype != PAGE_COLD || e.owner != TENANT_W'(tenant)) begin
      fail({what, ": the page is not COLD with its owner"});
      return;
    end
    if (e.reserved != '0 || e.reserved_low != '0 || e.layout.cold.block[0].len > 11'd1024) begin
      fail({what, ": reserved bits set in the COLD entry"});
    end
    load_cold_page(e, page, bad);
    if (bad) fail({what, ": a stored block does not decode"});
    for (int i = 0; i < block_size / 16; i++) begin
      if (page[i] !== model_line(hpn, i)) fail($sformatf("%s: line %0d differs", what, i));
      if (e.zero_map[i] != (model_line(hpn, i) == '0)) fail($sformatf("%s: zero bit %0d", what, i));
    end
    for (int b = 0; b < 4; b++) begin
      int len;
      longint ptr;
      len = int'(e.layout.cold.block[b].len);
      ptr = longint'(e.layout.cold.block[b].ptr);
      if (len == 0) begin
        if (!zero_block(page, b)) fail({what, ": a nonzero block stored with length 0"});
        if (ptr != 0) fail({what, ": a zero block has a chunk pointer"});
      end else if (len > 512 && len != 1024) begin
        fail({what, ": a block length outside the stored range"});
      end else if (!live.exists(ptr) || live[ptr].cclass != class_of_len(len) ||
                   live[ptr].tenant != tenant) begin
        fail($sformatf("%s: block %0d is not on its own chunk of the smallest class", what, b));
      end
    end
  endfunction

  // Chunks of an entry, for the ownership check
  function automatic void entry_chunks(input entry_t e, ref longint ptrs[$]);
    if (e.ptype == PAGE_HOT) begin
      ptrs.push_back(longint'(e.layout.hot.chunk_ptr));
    end else if (e.ptype == PAGE_COLD) begin
      for (int b = 0; b < 4; b++) begin
        if (e.layout.cold.block[b].len != '0) ptrs.push_back(longint'(e.layout.cold.block[b].ptr));
      end
    end
  endfunction

  // Page contents for the cold tests: zero, repeating, text-like and random blocks
  function automatic page_t mixed_page(input int seed_kind);
    page_t page;
    logic [63:0] word;
    for (int k = 0; k < block_size / 16; k++) begin
      int b;
      int i;
      int kind;
      b = k / 16;
      i = k % 16;
      kind = (b + seed_kind) % 4;
      if (i == 0) word = {$urandom, $urandom};
      begin
        case (kind)
          0: page[16*b+i] = '0;
          1: page[16*b+i] = {8{word}};
          2: begin
            line_t line;
            int source;
            int position;
            // Random draws go to variables first, so that an index never holds a call
            source   = $urandom % 4;
            position = $urandom % 64;
            line = (i < 4) ? random_line() : page[16*b+source];
            line[8*position+:8] = 8'($urandom);
            page[16*b+i] = line;
          end
          default: page[16*b+i] = random_line();
        endcase
      end
    end
    return page;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Tests
  task automatic test_relayout();
    page_t page;
    line_t lines[$];
    logic [STRB_W-1:0] masks[$];
    int tag;
    int count_before;
    for (int i = 0; i < 64; i++) page[i] = rep8_line();
    for (int i = 0; i < 8; i++) page[3+7*i] = b4d1_line();
    page[5] = '0;
    page[6] = b8d1_line();
    store_page(24'h100, 0, page);
    if (entries[24'h100].layout.hot.slot_size != SLOT_16 ||
        entries[24'h100].layout.hot.exc_count != entries[24'h100].layout.hot.exc_cap) begin
      fail("relayout: the starting page does not have its exceptions full");
    end
    // A zero write to an exception line sets its zero bit and keeps the exception
    entries[24'h100].zero_map[3] = 1'b1;
    model_lines[longint'(24'h100)*64+3] = '0;
    count_before = relayouts[0];
    lines.push_back(b4d1_line());
    masks.push_back('1);
    lines.push_back(random_line());
    masks.push_back(64'h0000_ffff_0000_ff0f);
    tag = park_write(24'h100, 0, 40, lines, masks);
    expect_write(24'h100, 40, lines, masks);
    wait_done('{tag});
    wait_idle();
    check_resp(tag, RESP_OKAY, "relayout");
    check_page(24'h100, 0, "relayout");
    if (relayouts[0] != count_before + 1) fail("relayout: relayout counter did not count once");
    check_chunks("relayout");
  endtask

  // S = 16 with eight exceptions and S = 32 both need 2 KB, and the smaller slot wins
  task automatic test_tie();
    page_t page;
    line_t lines[$];
    logic [STRB_W-1:0] masks[$];
    int tag;
    for (int i = 0; i < 64; i++) page[i] = rep8_line();
    store_page(24'h180, 0, page);
    for (int k = 0; k < 8; k++) begin
      lines.push_back(b4d1_line());
      masks.push_back('1);
    end
    tag = park_write(24'h180, 0, 8, lines, masks);
    expect_write(24'h180, 8, lines, masks);
    wait_done('{tag});
    wait_idle();
    check_resp(tag, RESP_OKAY, "tie");
    check_page(24'h180, 0, "tie");
    if (entries[24'h180].layout.hot.slot_size != SLOT_16 ||
        entries[24'h180].layout.hot.chunk_class != CHUNK_2KB) begin
      fail("tie: expected S = 16 in a 2 KB chunk");
    end
    check_chunks("tie");
  endtask

  task automatic test_zero_first_write();
    line_t lines[$];
    logic [STRB_W-1:0] masks[$];
    int tag;
    int count_before;
    count_before = relayouts[1];
    store_page(24'h200, 1, zero_page());
    lines = '{b8d1_line(), random_line(), rep8_line()};
    masks = '{'1, 64'h00ff_0000_0000_00ff, '1};
    tag   = park_write(24'h200, 1, 3, lines, masks);
    expect_write(24'h200, 3, lines, masks);
    wait_done('{tag});
    wait_idle();
    check_resp(tag, RESP_OKAY, "zero page");
    check_page(24'h200, 1, "zero page");
    if (entries[24'h200].layout.hot.slot_size != SLOT_0) fail("zero page: expected S = 0");
    if (relayouts[1] != count_before) fail("zero page: a first write counted as a relayout");
    check_chunks("zero page");
  endtask

  task automatic test_becomes_zero();
    page_t page;
    line_t lines[$];
    logic [STRB_W-1:0] masks[$];
    int tag;
    page = zero_page();
    page[9] = random_line();
    page[10] = b8d1_line();
    store_page(24'h300, 2, page);
    lines = '{'0, '0};
    masks = '{'1, '1};
    tag   = park_write(24'h300, 2, 9, lines, masks);
    expect_write(24'h300, 9, lines, masks);
    wait_done('{tag});
    wait_idle();
    check_resp(tag, RESP_OKAY, "becomes zero");
    check_page(24'h300, 2, "becomes zero");
    if (entries[24'h300] != '0) fail("becomes zero: entry is not the all-zero entry");
    check_chunks("becomes zero");
  endtask

  task automatic test_merge_two();
    page_t page;
    line_t first_lines[$];
    line_t second_lines[$];
    logic [STRB_W-1:0] first_masks[$];
    logic [STRB_W-1:0] second_masks[$];
    int tags[$];
    for (int i = 0; i < 64; i++) page[i] = (i % 3 == 0) ? '0 : b8d1_line();
    store_page(24'h400, 3, page);
    hold_block   = 1;
    first_lines  = '{random_line(), random_line()};
    first_masks  = '{'1, '1};
    second_lines = '{random_line(), b4d1_line(), random_line()};
    second_masks = '{64'hffff_0000_ffff_0000, '1, 64'h1};
    tags.push_back(park_write(24'h400, 3, 20, first_lines, first_masks));
    expect_write(24'h400, 20, first_lines, first_masks);
    tags.push_back(park_write(24'h400, 3, 21, second_lines, second_masks));
    expect_write(24'h400, 21, second_lines, second_masks);
    repeat (100) @(posedge clk);
    hold_block = 0;
    wait_done(tags);
    wait_idle();
    foreach (tags[k]) check_resp(tags[k], RESP_OKAY, "merge");
    if (hold_requests[24'h400] != 1) fail("merge: the two parks did not share one job");
    check_page(24'h400, 3, "merge");
    check_chunks("merge");
  endtask

  task automatic test_both_buffers();
    int tags[$];
    holds_max  = 0;
    hold_block = 1;
    for (int p = 0; p < 2; p++) begin
      page_t page;
      line_t lines[$];
      logic [STRB_W-1:0] masks[$];
      for (int i = 0; i < 64; i++) page[i] = (p == 0) ? rep8_line() : random_line();
      store_page(24'h500 + p, p, page);
      lines = '{random_line()};
      masks = '{'1};
      tags.push_back(park_write(24'h500 + p, p, 63, lines, masks));
      expect_write(24'h500 + p, 63, lines, masks);
    end
    repeat (60) @(posedge clk);
    hold_block = 0;
    wait_done(tags);
    wait_idle();
    if (holds_max != 2) fail("both buffers: the two jobs did not run together");
    foreach (tags[k]) check_resp(tags[k], RESP_OKAY, "both buffers");
    check_page(24'h500, 0, "both buffers");
    check_page(24'h501, 1, "both buffers");
    check_chunks("both buffers");
  endtask

  // A refused job answers SLVERR and leaves the page as it was
  task automatic expect_refused(input logic [HPN_W-1:0] hpn, input int tenant, input int tag,
                                input entry_t old_entry, input string what);
    wait_done('{tag});
    wait_idle();
    check_resp(tag, RESP_SLVERR, what);
    if (entry_of(hpn) !== old_entry) fail({what, ": entry changed"});
    check_page(hpn, tenant, what);
    check_chunks(what);
  endtask

  task automatic test_quota();
    line_t lines[$];
    logic [STRB_W-1:0] masks[$];
    int tag;
    int count_before;
    store_page(24'h600, 1, zero_page());
    quota[1] = usage[1] + 64;
    count_before = err_space[1];
    lines = '{random_line(), random_line()};
    masks = '{'1, '1};
    tag = park_write(24'h600, 1, 0, lines, masks);
    expect_refused(24'h600, 1, tag, '0, "quota");
    if (err_space[1] != count_before + 1) fail("quota: space error not counted");
    quota[1] = 0;
  endtask

  task automatic test_no_space();
    page_t page;
    line_t lines[$];
    logic [STRB_W-1:0] masks[$];
    int tag;
    int count_before;
    for (int i = 0; i < 64; i++) page[i] = rep8_line();
    store_page(24'h700, 2, page);
    alloc_fail = 1;
    count_before = err_space[2];
    lines = '{random_line()};
    masks = '{'1};
    tag = park_write(24'h700, 2, 7, lines, masks);
    expect_refused(24'h700, 2, tag, entries[24'h700], "no space");
    alloc_fail = 0;
    if (err_space[2] != count_before + 1) fail("no space: space error not counted");
  endtask

  // An allocation that failed on a DRAM error aborts the rewrite as an error, not for space
  task automatic test_alloc_error();
    page_t page;
    line_t lines[$];
    logic [STRB_W-1:0] masks[$];
    int tag;
    int errs;
    int before_jobs;
    int before_memory;
    int before_space;
    for (int i = 0; i < 64; i++) page[i] = rep8_line();
    store_page(24'h780, 2, page);
    errs = mig_errs;
    before_jobs = job_errors[2];
    before_memory = err_memory[2];
    before_space = err_space[2];
    alloc_err = 1;
    lines = '{random_line()};
    masks = '{'1};
    tag = park_write(24'h780, 2, 7, lines, masks);
    expect_refused(24'h780, 2, tag, entries[24'h780], "allocation error");
    alloc_err = 0;
    if (mig_errs != errs + 1) fail("allocation error: migration error not signalled once");
    if (job_errors[2] != before_jobs + 1) fail("allocation error: job error not counted once");
    if (err_memory[2] != before_memory + 1) fail("allocation error: memory error not counted");
    if (err_space[2] != before_space) fail("allocation error: counted as a space error");
  endtask

  task automatic test_error(input int phase);
    page_t page;
    line_t lines[$];
    logic [STRB_W-1:0] masks[$];
    int tag;
    int errs;
    int count_before;
    logic [HPN_W-1:0] hpn;
    string what;
    what = $sformatf("error in phase %0d", phase);
    hpn  = 24'h800 + HPN_W'(phase);
    for (int i = 0; i < 64; i++) page[i] = (i < 32) ? b8d1_line() : '0;
    store_page(hpn, 0, page);
    errs = mig_errs;
    count_before = err_memory[0];
    case (phase % 4)
      0: lookup_err_armed = 1;
      1: read_err_armed = 1;
      2: write_err_armed = 1;
      default: commit_err_armed = 1;
    endcase
    lines = '{random_line(), random_line()};
    masks = '{'1, '1};
    tag   = park_write(hpn, 0, 40, lines, masks);
    expect_refused(hpn, 0, tag, entries[hpn], what);
    if (mig_errs != errs + 1) fail({what, ": migration error not signalled once"});
    if (err_memory[0] != count_before + 1) fail({what, ": memory error not counted"});
  endtask

  // More pages than queue entries while no hold is granted: parks wait at the port, none is lost
  task automatic test_queue_full();
    int tags[$];
    hold_block = 1;
    for (int p = 0; p < 12; p++) begin
      line_t lines[$];
      logic [STRB_W-1:0] masks[$];
      store_page(24'hD00 + HPN_W'(p), p % 4, zero_page());
      lines = '{rep8_line()};
      masks = '{'1};
      tags.push_back(park_write(24'hD00 + HPN_W'(p), p % 4, p, lines, masks));
      expect_write(24'hD00 + HPN_W'(p), p, lines, masks);
    end
    repeat (200) @(posedge clk);
    if (park_q.size() + int'(park_valid) < 3) fail("queue full: more parks taken than entries");
    hold_block = 0;
    wait_done(tags);
    wait_idle();
    foreach (tags[k]) check_resp(tags[k], RESP_OKAY, "queue full");
    for (int p = 0; p < 12; p++) check_page(24'hD00 + HPN_W'(p), p % 4, "queue full");
    check_chunks("queue full");
  endtask

  // A stored slot with an unknown header fails the job like an error response
  task automatic test_decode_fault();
    page_t page;
    line_t lines[$];
    logic [STRB_W-1:0] masks[$];
    int tag;
    int errs;
    int count_before;
    entry_t old_entry;
    line_t beat;
    for (int i = 0; i < 64; i++) page[i] = rep8_line();
    store_page(24'hE00, 2, page);
    old_entry = entries[24'hE00];
    if (old_entry.layout.hot.slot_size != SLOT_16) fail("decode fault: expected S = 16");
    beat = dram_read(longint'(old_entry.layout.hot.chunk_ptr) + 5);
    beat[8*16+:8] = 8'h07;
    dram[longint'(old_entry.layout.hot.chunk_ptr)+5] = beat;
    errs = mig_errs;
    count_before = err_memory[2];
    lines = '{random_line()};
    masks = '{'1};
    tag = park_write(24'hE00, 2, 60, lines, masks);
    wait_done('{tag});
    wait_idle();
    check_resp(tag, RESP_SLVERR, "decode fault");
    if (entry_of(24'hE00) !== old_entry) fail("decode fault: entry changed");
    if (mig_errs != errs + 1) fail("decode fault: migration error not signalled once");
    if (err_memory[2] != count_before + 1) fail("decode fault: memory error not counted");
    check_chunks("decode fault");
  endtask

  // Jobs start round robin over tenants, oldest first within a tenant
  task automatic test_start_order();
    int tags[$];
    logic [HPN_W-1:0] order[$];
    logic [HPN_W-1:0] expected[$];
    int tenants[$];
    hold_block = 1;
    tenants = '{0, 0, 0, 1, 0};
    foreach (tenants[k]) begin
      line_t lines[$];
      logic [STRB_W-1:0] masks[$];
      store_page(24'hF00 + HPN_W'(k), tenants[k], zero_page());
      lines = '{rep8_line()};
      masks = '{'1};
      tags.push_back(park_write(24'hF00 + HPN_W'(k), tenants[k], k, lines, masks));
      expect_write(24'hF00 + HPN_W'(k), k, lines, masks);
      // The first two pages take both buffers count_before the others arrive
      if (k == 1) repeat (50) @(posedge clk);
    end
    hold_order.delete();
    repeat (50) @(posedge clk);
    hold_block = 0;
    wait_done(tags);
    wait_idle();
    foreach (tags[k]) check_resp(tags[k], RESP_OKAY, "start order");
    foreach (hold_order[k])
      if (hold_order[k] >= 24'hF00 && hold_order[k] < 24'hF05) order.push_back(hold_order[k]);
    expected = '{24'hF03, 24'hF02, 24'hF04};
    if (order != expected) begin
      fail($sformatf("start order: holds requested for %p, expected %p", order, expected));
    end
  endtask

  task automatic test_pause();
    line_t lines[$];
    logic [STRB_W-1:0] masks[$];
    int tag;
    int requests;
    store_page(24'h900, 3, zero_page());
    pause = 1'b1;
    requests = hold_requests.exists(24'h900) ? hold_requests[24'h900] : 0;
    lines = '{rep8_line()};
    masks = '{'1};
    tag = park_write(24'h900, 3, 1, lines, masks);
    expect_write(24'h900, 1, lines, masks);
    repeat (300) @(posedge clk);
    if (hold_requests.exists(24'h900) && hold_requests[24'h900] != requests) begin
      fail("pause: a job started while paused");
    end
    if (!idle) fail("pause: a queued job that cannot start keeps the unit busy");
    if (done_resp.exists(tag)) fail("pause: the park completed while paused");
    pause = 1'b0;
    wait_done('{tag});
    wait_idle();
    check_resp(tag, RESP_OKAY, "pause");
    check_page(24'h900, 3, "pause");
  endtask

  // Random parks over a few pages of every tenant, with both buffers busy
  task automatic test_random(input logic [HPN_W-1:0] base, input int rounds);
    int tags[$];
    for (int p = 0; p < 8; p++) begin
      page_t page;
      for (int i = 0; i < 64; i++) begin
        case ($urandom % 5)
          0: page[i] = '0;
          1: page[i] = rep8_line();
          2: page[i] = b8d1_line();
          3: page[i] = b4d1_line();
          default: page[i] = (p < 4) ? rep8_line() : random_line();
        endcase
      end
      store_page(base + p, p % 4, page);
    end
    for (int r = 0; r < rounds; r++) begin
      int p;
      int first;
      int count;
      line_t lines[$];
      logic [STRB_W-1:0] masks[$];
      p = $urandom % 8;
      first = $urandom % 64;
      count = 1 + $urandom % 4;
      if (first + count > 64) count = 64 - first;
      lines.delete();
      masks.delete();
      for (int k = 0; k < count; k++) begin
        case ($urandom % 4)
          0: lines.push_back('0);
          1: lines.push_back(rep8_line());
          2: lines.push_back(b4d1_line());
          default: lines.push_back(random_line());
        endcase
        masks.push_back(chance(70) ? '1 : {$urandom, $urandom});
      end
      tags.push_back(park_write(base + HPN_W'(p), p % 4, first, lines, masks));
      expect_write(base + HPN_W'(p), first, lines, masks);
      repeat ($urandom % 40) @(posedge clk);
    end
    wait_done(tags);
    wait_idle();
    foreach (tags[k]) check_resp(tags[k], RESP_OKAY, "random");
    for (int p = 0; p < 8; p++) check_page(base + HPN_W'(p), p % 4, "random");
    check_chunks("random");
  endtask

  // Reset in the middle of a job, then a park in the first cycle after reset. Software
  // reinitializes after a reset, so the models start over.
  int mem_reads = 0;
  int mem_beats = 0;

  always @(posedge clk) begin
    if (rst_n && mem_rd_valid && mem_rd_ready) mem_reads++;
    if (rst_n && mem_wdata_valid && mem_wdata_ready) mem_beats++;
  end

  // Phase 0 resets during the page load, phase 1 during the write-out
  task automatic test_reset(input int phase);
    page_t page;
    line_t lines[$];
    logic [STRB_W-1:0] masks[$];
    int tag;
    for (int i = 0; i < 64; i++) page[i] = (i % 2) ? random_line() : b8d1_line();
    store_page(24'hC00, 1, page);
    lines = '{random_line()};
    masks = '{'1};
    if (phase == 0) begin
      int reads;
      reads = mem_reads;
      tag   = park_write(24'hC00, 1, 12, lines, masks);
      while (mem_reads == reads) @(posedge clk);
    end else begin
      int beats;
      beats = mem_beats;
      tag   = park_write(24'hC00, 1, 12, lines, masks);
      while (mem_beats == beats) @(posedge clk);
    end
    repeat ($urandom % 4) @(posedge clk);
    if (idle) fail("reset: the job ended before the reset");
    rst_n <= 1'b0;
    repeat (6) @(posedge clk);
    entries.delete();
    live.delete();
    model_lines.delete();
    done_resp.delete();
    park_q.delete();
    foreach (usage[t]) usage[t] = 0;
    foreach (reserved_valid[j]) reserved_valid[j] = 0;
    store_page(24'hC01, 2, zero_page());
    lines = '{b8d1_line()};
    tag   = park_write(24'hC01, 2, 30, lines, masks);
    expect_write(24'hC01, 30, lines, masks);
    rst_n <= 1'b1;
    wait_done('{tag});
    wait_idle();
    check_resp(tag, RESP_OKAY, "reset");
    check_page(24'hC01, 2, "reset");
    check_chunks("reset");
  endtask

  // Reset in mid-release: the walk and its status clear, and a release written in the first
  // cycle after the reset runs
  task automatic test_release_reset();
    logic [HPN_W-1:0] base;
    base = 24'h3500;
    set_partition(1, base, base + 24'h10);
    for (int k = 0; k < 4; k++) store_page(base + HPN_W'(k), 1, mixed_page(k));
    start_release(1, base, base + 4);
    while (!hold_requests.exists(base + 1)) @(posedge clk);
    repeat ($urandom % 8) @(posedge clk);
    rst_n <= 1'b0;
    repeat (6) @(posedge clk);
    if (release_busy || release_done || release_err || release_next != '0) begin
      fail("release reset: status not cleared");
    end
    entries.delete();
    live.delete();
    model_lines.delete();
    done_resp.delete();
    park_q.delete();
    foreach (usage[t]) usage[t] = 0;
    foreach (reserved_valid[j]) reserved_valid[j] = 0;
    hold_requests.delete();
    store_page(base + 8, 1, mixed_page(1));
    store_cold_page(base + 9, 1, mixed_page(2));
    rst_n <= 1'b1;
    start_release(1, base + 8, base + 10);
    wait_release();
    if (release_err || !release_done) fail("release reset: release after the reset failed");
    for (int k = 8; k < 10; k++) begin
      if (entry_of(base + HPN_W'(k)) !== '0) fail("release reset: page not released");
    end
    check_chunks("release reset");
    scan_tenant_en   = '0;
    release_range_on = 0;
  endtask

  // ------------------------------------------------------------------------------------------
  // Cold page tests
  task automatic push_demote(input logic [HPN_W-1:0] hpn, input int tenant);
    demote_req_t d;
    d.tenant = TENANT_W'(tenant);
    d.hpn = hpn;
    demote_pages[hpn] = 1;
    demote_q.push_back(d);
  endtask

  // The first block read of a job that loads hpn, by the block it belongs to
  function automatic int first_block_read(input entry_t e);
    foreach (read_log[k]) begin
      for (int b = 0; b < 4; b++) begin
        if (e.layout.cold.block[b].len != '0 &&
            read_log[k] == longint'(e.layout.cold.block[b].ptr)) return b;
      end
    end
    return -1;
  endfunction

  // Promotion with two parked reads and a parked write: the reads are answered from the buffer
  // count_before the commit, the block of the first requested line is read first, and the page
  // becomes HOT with the write merged
  task automatic test_promote(input logic [HPN_W-1:0] hpn, input int tenant, input int kind);
    page_t page;
    line_t lines[$];
    logic [STRB_W-1:0] masks[$];
    entry_t old_entry;
    int tags[$];
    int before_promotions;
    int before_lines;
    int first_read;
    int first_block;
    string what;
    what = $sformatf("promote %0h", hpn);
    page = mixed_page(kind);
    store_cold_page(hpn, tenant, page, (kind == 3) ? 4'b0010 : 4'b0000);
    check_cold_page(hpn, tenant, {what, ", as stored"});
    old_entry = entries[hpn];
    before_promotions = promotions[tenant];
    before_lines = cold_line_rd[tenant];
    read_log.delete();
    hold_block = 1;
    first_read = 16 * ((kind + 2) % 4) + 5;
    first_block = first_read / 16;
    tags.push_back(park_read(hpn, tenant, first_read, 3));
    tags.push_back(park_read(hpn, tenant, (first_read + 20) % 58, 6));
    lines = '{b8d1_line(), random_line()};
    masks = '{'1, 64'h00ff_0000_ffff_0f0f};
    tags.push_back(park_write(hpn, tenant, 62, lines, masks));
    expect_write(hpn, 62, lines, masks);
    repeat (20) @(posedge clk);
    hold_block = 0;
    wait_done(tags);
    wait_idle();
    foreach (tags[k]) check_resp(tags[k], RESP_OKAY, what);
    check_page(hpn, tenant, what);
    check_chunks(what);
    if (promotions[tenant] != before_promotions + 1) fail({what, ": promotion not counted once"});
    if (cold_line_rd[tenant] != before_lines + 9) fail({what, ": cold lines not counted"});
    if (!commit_cycle.exists(hpn) || done_cycle[tags[0]] >= commit_cycle[hpn]) begin
      fail({what, ": a read was not answered before the commit"});
    end
    if (old_entry.layout.cold.block[first_block].len != '0 &&
        first_block_read(old_entry) != first_block) begin
      fail($sformatf("%s: block %0d read first, expected %0d", what, first_block_read(old_entry),
                     first_block));
    end
  endtask

  // A COLD page whose four blocks are all raw has 64 beats of block reads in flight
  task automatic test_promote_raw(input logic [HPN_W-1:0] hpn, input int tenant);
    page_t page;
    int tags[$];
    int before_promotions;
    string what;
    what = $sformatf("promote raw %0h", hpn);
    for (int i = 0; i < 64; i++) page[i] = random_line();
    store_cold_page(hpn, tenant, page, 4'b1111);
    for (int b = 0; b < NUM_BLOCKS; b++) begin
      if (entries[hpn].layout.cold.block[b].len != 11'd1024) fail({what, ": block not stored raw"});
    end
    check_cold_page(hpn, tenant, {what, ", as stored"});
    before_promotions = promotions[tenant];
    tags.push_back(park_read(hpn, tenant, 37, 1));
    wait_done(tags);
    wait_idle();
    check_resp(tags[0], RESP_OKAY, what);
    check_page(hpn, tenant, what);
    check_chunks(what);
    if (promotions[tenant] != before_promotions + 1) fail({what, ": promotion not counted once"});
  endtask

  // A promotion refused for quota leaves the page COLD: reads OKAY, the write SLVERR
  task automatic test_promote_skipped();
    page_t page;
    line_t lines[$];
    logic [STRB_W-1:0] masks[$];
    entry_t old_entry;
    int rd;
    int wr;
    int before_skipped;
    int before_space;
    logic [HPN_W-1:0] hpn;
    hpn = 24'h1200;
    page = mixed_page(2);
    store_cold_page(hpn, 2, page);
    old_entry = entries[hpn];
    before_skipped = promo_skipped[2];
    before_space = err_space[2];
    quota[2] = usage[2] + 64;
    rd = park_read(hpn, 2, 17, 30);
    lines = '{random_line()};
    masks = '{'1};
    wr = park_write(hpn, 2, 3, lines, masks);
    wait_done('{rd, wr});
    wait_idle();
    quota[2] = 0;
    check_resp(rd, RESP_OKAY, "skipped promotion");
    check_resp(wr, RESP_SLVERR, "skipped promotion");
    if (entry_of(hpn) !== old_entry) fail("skipped promotion: entry changed");
    check_cold_page(hpn, 2, "skipped promotion");
    check_chunks("skipped promotion");
    if (promo_skipped[2] != before_skipped + 1) fail("skipped promotion: not counted once");
    if (err_space[2] != before_space + 1) fail("skipped promotion: space error not counted");
  endtask

  // A promotion whose allocation fails on a DRAM error is a job error, not a skipped promotion
  task automatic test_promote_alloc_error();
    page_t page;
    line_t lines[$];
    logic [STRB_W-1:0] masks[$];
    entry_t old_entry;
    int rd;
    int wr;
    int errs;
    int before_jobs;
    int before_memory;
    int before_space;
    int before_skipped;
    logic [HPN_W-1:0] hpn;
    hpn = 24'h1280;
    page = mixed_page(2);
    store_cold_page(hpn, 2, page);
    old_entry = entries[hpn];
    errs = mig_errs;
    before_jobs = job_errors[2];
    before_memory = err_memory[2];
    before_space = err_space[2];
    before_skipped = promo_skipped[2];
    alloc_err = 1;
    rd = park_read(hpn, 2, 17, 30);
    lines = '{random_line()};
    masks = '{'1};
    wr = park_write(hpn, 2, 3, lines, masks);
    wait_done('{rd, wr});
    wait_idle();
    alloc_err = 0;
    check_resp(rd, RESP_OKAY, "promotion allocation error");
    check_resp(wr, RESP_SLVERR, "promotion allocation error");
    if (entry_of(hpn) !== old_entry) fail("promotion allocation error: entry changed");
    check_cold_page(hpn, 2, "promotion allocation error");
    check_chunks("promotion allocation error");
    if (mig_errs != errs + 1) fail("promotion allocation error: migration error not signalled once");
    if (job_errors[2] != before_jobs + 1) fail("promotion allocation error: job error not counted once");
    if (err_memory[2] != before_memory + 1) fail("promotion allocation error: memory error not counted");
    if (err_space[2] != before_space) fail("promotion allocation error: counted as a space error");
    if (promo_skipped[2] != before_skipped) fail("promotion allocation error: counted as skipped");
  endtask

  // Errors on each phase of a promotion: 0 the lookup, 1 a block read, 2 a malformed block,
  // 3 a chunk write, 4 the commit. Reads answered count_before the failure keep their OKAY.
  task automatic test_promote_error(input int phase);
    page_t page;
    line_t lines[$];
    logic [STRB_W-1:0] masks[$];
    entry_t old_entry;
    int rd;
    int wr;
    int errs;
    int before_jobs;
    int before_memory;
    logic [HPN_W-1:0] hpn;
    string what;
    what = $sformatf("promotion error %0d", phase);
    hpn = 24'h1300 + HPN_W'(phase);
    page = mixed_page(1);
    store_cold_page(hpn, 0, page);
    old_entry = entries[hpn];
    if (old_entry.layout.cold.block[1].len == '0 || old_entry.layout.cold.block[1].len > 11'd512) begin
      fail({what, ": block 1 is expected to be an LZ4 stream"});
    end
    errs = mig_errs;
    before_jobs = job_errors[0];
    before_memory = err_memory[0];
    case (phase)
      0: lookup_err_armed = 1;
      1: read_err_armed = 1;
      2: begin
        line_t beat;
        beat = dram_read(longint'(old_entry.layout.cold.block[1].ptr));
        beat[7:0] = 8'hf0;
        beat[15:8] = 8'hff;
        beat[23:16] = 8'hff;
        beat[31:24] = 8'hff;
        dram[longint'(old_entry.layout.cold.block[1].ptr)] = beat;
      end
      3: write_err_armed = 1;
      default: commit_err_armed = 1;
    endcase
    rd = park_read(hpn, 0, 18, 4);
    lines = '{b4d1_line()};
    masks = '{'1};
    wr = park_write(hpn, 0, 40, lines, masks);
    wait_done('{rd, wr});
    wait_idle();
    check_resp(rd, (phase >= 3) ? RESP_OKAY : RESP_SLVERR, what);
    check_resp(wr, RESP_SLVERR, what);
    if (entry_of(hpn) !== old_entry) fail({what, ": entry changed"});
    if (phase != 2) check_cold_page(hpn, 0, what);
    check_chunks(what);
    if (mig_errs != errs + 1) fail({what, ": migration error not signalled once"});
    if (job_errors[0] != before_jobs + 1) fail({what, ": job error not counted once"});
    if (err_memory[0] != before_memory + ((phase >= 3) ? 1 : 2)) begin
      fail({what, ": memory errors not counted per SLVERR"});
    end
  endtask

  task automatic wait_demotion_end(input int tenant, input int count_before);
    while (demotions[tenant] + demo_abandoned[tenant] + job_errors[tenant] == count_before) @(posedge clk);
    wait_idle();
  endtask

  // Demotion of a HOT page: kind 0 has a zero, a repeating, a text-like and a random block and
  // commits; kind 1 is random in every block and gives up for size
  task automatic test_demote(input logic [HPN_W-1:0] hpn, input int tenant, input int kind);
    page_t page;
    entry_t old_entry;
    int count_before;
    int before_demotions;
    int before_abandoned;
    string what;
    what = $sformatf("demotion %0h", hpn);
    if (kind == 0) begin
      page = mixed_page(tenant);
    end else begin
      for (int i = 0; i < 64; i++) page[i] = random_line();
    end
    store_page(hpn, tenant, page);
    old_entry = entries[hpn];
    count_before = demotions[tenant] + demo_abandoned[tenant] + job_errors[tenant];
    before_demotions = demotions[tenant];
    before_abandoned = demo_abandoned[tenant];
    push_demote(hpn, tenant);
    wait_demotion_end(tenant, count_before);
    if (kind == 0) begin
      if (demotions[tenant] != before_demotions + 1) fail({what, ": demotion not counted"});
      check_cold_page(hpn, tenant, what);
    end else begin
      if (demo_abandoned[tenant] != before_abandoned + 1) fail({what, ": abandon not counted"});
      if (entry_of(hpn) !== old_entry) fail({what, ": entry changed"});
      check_page(hpn, tenant, what);
    end
    check_chunks(what);
  endtask

  // A demotion asks for no quota, so it also runs for a tenant at its quota
  task automatic test_demote_at_quota();
    quota[2] = usage[2] + 64 * 64;
    test_demote(24'h1403, 2, 0);
    quota[2] = 0;
  endtask

  // A request waiting on the page makes the demotion give up: 0 right after the grant, 1
  // during the compression, 2 during the write-out
  task automatic test_demote_waiting(input int phase);
    page_t page;
    entry_t old_entry;
    logic [HPN_W-1:0] hpn;
    int count_before;
    int before_abandoned;
    string what;
    what = $sformatf("demotion waiting %0d", phase);
    hpn = 24'h1500 + HPN_W'(phase);
    page = mixed_page(phase);
    store_page(hpn, 1, page);
    old_entry = entries[hpn];
    count_before = demotions[1] + demo_abandoned[1] + job_errors[1];
    before_abandoned = demo_abandoned[1];
    push_demote(hpn, 1);
    case (phase)
      0: while (!(holds[0].granted && holds[0].hpn == hpn) &&
                !(holds[1].granted && holds[1].hpn == hpn)) @(posedge clk);
      1: begin
        int reads;
        reads = mem_reads;
        while (mem_reads == reads) @(posedge clk);
        repeat (300) @(posedge clk);
      end
      default: begin
        int beats;
        beats = mem_beats;
        while (mem_beats == beats) @(posedge clk);
      end
    endcase
    waiting_hpn = hpn;
    waiting_forced = 1;
    wait_demotion_end(1, count_before);
    waiting_forced = 0;
    if (demo_abandoned[1] != before_abandoned + 1) fail({what, ": abandon not counted"});
    if (entry_of(hpn) !== old_entry) fail({what, ": entry changed"});
    check_page(hpn, 1, what);
    check_chunks(what);
  endtask

  // Errors on each phase of a demotion: 0 the lookup, 1 a hot read, 2 a block write, 3 the
  // commit
  task automatic test_demote_error(input int phase);
    page_t page;
    entry_t old_entry;
    logic [HPN_W-1:0] hpn;
    int count_before;
    int errs;
    string what;
    what = $sformatf("demotion error %0d", phase);
    hpn = 24'h1600 + HPN_W'(phase);
    page = mixed_page(phase + 1);
    store_page(hpn, 0, page);
    old_entry = entries[hpn];
    count_before = job_errors[0];
    errs = mig_errs;
    case (phase)
      0: lookup_err_armed = 1;
      1: read_err_armed = 1;
      2: write_err_armed = 1;
      default: commit_err_armed = 1;
    endcase
    push_demote(hpn, 0);
    while (job_errors[0] == count_before) @(posedge clk);
    wait_idle();
    if (entry_of(hpn) !== old_entry) fail({what, ": entry changed"});
    if (mig_errs != errs + 1) fail({what, ": migration error not signalled once"});
    check_page(hpn, 0, what);
    check_chunks(what);
  endtask

  // A relayout of a page queued behind its demotion: while the demotion waits for its hold a
  // write parks, so the demotion gives up and the relayout runs on the HOT page. A park that
  // arrives while the demotion is still queued turns it into the rewrite.
  task automatic test_relayout_behind_demotion();
    page_t page;
    line_t lines[$];
    logic [STRB_W-1:0] masks[$];
    logic [HPN_W-1:0] hpn;
    int tag;
    int before_abandoned;
    int before_relayouts;
    int before_demotions;
    int requests;
    hpn = 24'h1700;
    page = mixed_page(2);
    store_page(hpn, 2, page);
    before_abandoned = demo_abandoned[2];
    before_relayouts = relayouts[2];
    hold_block = 1;
    requests = hold_requests.exists(hpn) ? hold_requests[hpn] : 0;
    push_demote(hpn, 2);
    while (!hold_requests.exists(hpn) || hold_requests[hpn] == requests) @(posedge clk);
    lines = '{random_line(), '0};
    masks = '{'1, '1};
    tag = park_write(hpn, 2, 20, lines, masks);
    expect_write(hpn, 20, lines, masks);
    repeat (40) @(posedge clk);
    hold_block = 0;
    wait_done('{tag});
    wait_idle();
    check_resp(tag, RESP_OKAY, "relayout behind demotion");
    if (demo_abandoned[2] != before_abandoned + 1) fail("relayout behind demotion: no abandon");
    if (relayouts[2] != before_relayouts + 1) fail("relayout behind demotion: no relayout");
    check_page(hpn, 2, "relayout behind demotion");
    check_chunks("relayout behind demotion");

    hpn = 24'h1701;
    store_page(hpn, 2, mixed_page(3));
    before_demotions = demotions[2] + demo_abandoned[2];
    before_relayouts = relayouts[2];
    pause = 1'b1;
    push_demote(hpn, 2);
    repeat (20) @(posedge clk);
    lines = '{b8d1_line()};
    masks = '{'1};
    tag = park_write(hpn, 2, 1, lines, masks);
    expect_write(hpn, 1, lines, masks);
    repeat (20) @(posedge clk);
    pause = 1'b0;
    wait_done('{tag});
    wait_idle();
    check_resp(tag, RESP_OKAY, "park joins a queued demotion");
    if (hold_requests[hpn] != 1) fail("park joins a queued demotion: more than one job ran");
    if (demotions[2] + demo_abandoned[2] != before_demotions) begin
      fail("park joins a queued demotion: a demotion ran");
    end
    if (relayouts[2] != before_relayouts + 1) fail("park joins a queued demotion: no relayout");
    check_page(hpn, 2, "park joins a queued demotion");
    check_chunks("park joins a queued demotion");
  endtask

  // Two demotions and a rewrite: the rewrite takes the second buffer, the second demotion waits
  task automatic test_demote_one_buffer();
    line_t lines[$];
    logic [STRB_W-1:0] masks[$];
    int tag;
    int count_before;
    store_page(24'h1800, 0, mixed_page(0));
    store_page(24'h1801, 1, mixed_page(1));
    store_page(24'h1802, 3, zero_page());
    count_before = demotions[0] + demotions[1];
    hold_order.delete();
    hold_block = 1;
    push_demote(24'h1800, 0);
    push_demote(24'h1801, 1);
    repeat (20) @(posedge clk);
    lines = '{rep8_line()};
    masks = '{'1};
    tag = park_write(24'h1802, 3, 9, lines, masks);
    expect_write(24'h1802, 9, lines, masks);
    repeat (60) @(posedge clk);
    if (hold_order.size() != 2 || hold_order[0] != 24'h1800 || hold_order[1] != 24'h1802) begin
      fail($sformatf("one demotion buffer: holds requested for %p", hold_order));
    end
    hold_block = 0;
    wait_done('{tag});
    while (demotions[0] + demotions[1] != count_before + 2) @(posedge clk);
    wait_idle();
    check_resp(tag, RESP_OKAY, "one demotion buffer");
    check_cold_page(24'h1800, 0, "one demotion buffer");
    check_cold_page(24'h1801, 1, "one demotion buffer");
    check_page(24'h1802, 3, "one demotion buffer");
    check_chunks("one demotion buffer");
  endtask

  // Pause (the first step of a flush) during a promotion and during a demotion: the running job
  // finishes count_before the unit reports idle, and a queued job does not start
  task automatic test_flush_during_job(input int kind);
    line_t lines[$];
    logic [STRB_W-1:0] masks[$];
    logic [HPN_W-1:0] hpn;
    int tags[$];
    int reads;
    int count_before;
    string what;
    what = $sformatf("flush during %s", (kind == 0) ? "promotion" : "demotion");
    hpn = 24'h1900 + HPN_W'(2 * kind);
    store_page(hpn + 1, 1, zero_page());
    count_before = demotions[1] + demo_abandoned[1];
    reads = mem_reads;
    if (kind == 0) begin
      store_cold_page(hpn, 1, mixed_page(1));
      tags.push_back(park_read(hpn, 1, 33, 2));
    end else begin
      store_page(hpn, 1, mixed_page(1));
      push_demote(hpn, 1);
    end
    while (mem_reads == reads) @(posedge clk);
    pause = 1'b1;
    lines = '{rep8_line()};
    masks = '{'1};
    tags.push_back(park_write(hpn + 1, 1, 0, lines, masks));
    expect_write(hpn + 1, 0, lines, masks);
    repeat (4) @(posedge clk);
    if (idle) fail({what, ": idle while the job runs"});
    while (!idle) @(posedge clk);
    repeat (20) @(posedge clk);
    if (!idle || hold_requests.exists(hpn + 1)) fail({what, ": a queued job started while paused"});
    if (kind == 0) begin
      check_resp(tags[0], RESP_OKAY, what);
      if (entry_of(hpn).ptype != PAGE_HOT) fail({what, ": the promotion did not commit"});
    end else begin
      if (demotions[1] + demo_abandoned[1] != count_before + 1) fail({what, ": demotion not ended"});
      check_cold_page(hpn, 1, what);
    end
    check_chunks(what);
    pause = 1'b0;
    wait_done(tags);
    wait_idle();
    check_page(hpn + 1, 1, what);
  endtask

  // An epoch from the command: the scanner looks up the pages of the unmarked region of the
  // partition and queues demotions of its HOT pages in ascending order within the tenant's
  // tokens, and leaves the marked region alone
  task automatic test_scan_demotions();
    logic [HPN_W-1:0] base;
    int offsets[$];
    int count_before;
    int lookups_before;
    base = 24'h2000;
    offsets = '{1, 5, 9, 67};
    foreach (offsets[k]) store_page(base + HPN_W'(offsets[k]), 1, mixed_page(k));
    count_before = demotions[1];
    lookups_before = scan_lookups;
    scan_part_base[1]  = base;
    scan_part_limit[1] = base + 24'h80;
    scan_tenant_en     = 4'b0010;
    demote_tokens[1]   = 16'd2;
    @(posedge clk);

    // RESTORE sets every hot bit, and the first scan after it only clears the access bits
    bits_unknown <= 1'b1;
    @(posedge clk);
    bits_unknown <= 1'b0;
    repeat (4100) @(posedge clk);
    epoch_cmd <= 1'b1;
    @(posedge clk);
    epoch_cmd <= 1'b0;
    repeat (4) @(posedge clk);
    while (scan_busy) @(posedge clk);

    mark_valid <= 1'b1;
    mark_hpn   <= base + 24'h41;
    @(posedge clk);
    mark_valid <= 1'b0;
    repeat (4) @(posedge clk);
    epoch_cmd <= 1'b1;
    @(posedge clk);
    epoch_cmd <= 1'b0;
    repeat (4) @(posedge clk);
    while (scan_busy) @(posedge clk);
    wait_idle();
    if (demotions[1] != count_before + 2) begin
      fail($sformatf("scan: %0d demotions, expected 2", demotions[1] - count_before));
    end
    if (scan_lookups - lookups_before < 6 || scan_lookups - lookups_before > 64) begin
      fail($sformatf("scan: %0d lookups, expected those of one region up to its second HOT page",
                     scan_lookups - lookups_before));
    end
    if (tokens_left[1] != '0) fail("scan: tokens left after two demotions");
    check_cold_page(base + 1, 1, "scan");
    check_cold_page(base + 5, 1, "scan");
    if (entry_of(base + 9).ptype != PAGE_HOT) fail("scan: a page demoted past the tokens");
    if (entry_of(base + 67).ptype != PAGE_HOT) fail("scan: a page of a marked region demoted");
    check_chunks("scan");
    scan_tenant_en = '0;
  endtask

  // Queued demotions are capped: with six demotions offered while paused, four are queued, the
  // rest wait at the port, and a park behind them is still taken
  task automatic test_demote_cap();
    line_t lines[$];
    logic [STRB_W-1:0] masks[$];
    int tag;
    int count_before;
    count_before = demotions[3];
    pause = 1'b1;
    for (int p = 0; p < 6; p++) begin
      store_page(24'h1a00 + HPN_W'(p), 3, mixed_page(p));
      push_demote(24'h1a00 + HPN_W'(p), 3);
    end
    store_page(24'h1a10, 3, zero_page());
    repeat (30) @(posedge clk);
    lines = '{rep8_line()};
    masks = '{'1};
    tag = park_write(24'h1a10, 3, 4, lines, masks);
    expect_write(24'h1a10, 4, lines, masks);
    repeat (30) @(posedge clk);
    if (park_q.size() != 0 || park_valid) fail("demotion cap: a park waits behind demotions");
    if (demote_q.size() + int'(demote_valid) != 2) begin
      fail($sformatf("demotion cap: %0d demotions wait at the port, expected 2",
                     demote_q.size() + int'(demote_valid)));
    end
    pause = 1'b0;
    wait_done('{tag});
    while (demotions[3] != count_before + 6) @(posedge clk);
    wait_idle();
    check_resp(tag, RESP_OKAY, "demotion cap");
    for (int p = 0; p < 6; p++) check_cold_page(24'h1a00 + HPN_W'(p), 3, "demotion cap");
    check_page(24'h1a10, 3, "demotion cap");
    check_chunks("demotion cap");
  endtask

  // A read answered early frees its tag, and a new park may take the tag while the promotion
  // still runs. The promotion must not follow the link of the new park: here two writes to
  // another page reuse the read's tag, and the promotion's write must still be merged alone.
  task automatic test_tag_reuse();
    line_t lines[$];
    logic [STRB_W-1:0] masks[$];
    logic [HPN_W-1:0] page_p;
    logic [HPN_W-1:0] page_q;
    int rd;
    int wr;
    int reuse[$];
    page_p = 24'h1b00;
    page_q = 24'h1b01;
    store_cold_page(page_p, 0, mixed_page(1));
    store_page(page_q, 0, zero_page());
    hold_block = 1;
    rd = park_read(page_p, 0, 2, 2);
    lines = '{random_line()};
    masks = '{'1};
    wr = park_write(page_p, 0, 60, lines, masks);
    expect_write(page_p, 60, lines, masks);
    repeat (20) @(posedge clk);
    hold_block = 0;
    wait_done('{rd});
    next_tag = rd;
    lines = '{b8d1_line()};
    reuse.push_back(park_write(page_q, 0, 7, lines, masks));
    expect_write(page_q, 7, lines, masks);
    next_tag = (rd + 48) % NUM_TRACKERS;
    lines = '{rep8_line()};
    reuse.push_back(park_write(page_q, 0, 8, lines, masks));
    expect_write(page_q, 8, lines, masks);
    wait_done('{wr});
    wait_done(reuse);
    wait_idle();
    check_resp(rd, RESP_OKAY, "tag reuse");
    check_resp(wr, RESP_OKAY, "tag reuse");
    foreach (reuse[k]) check_resp(reuse[k], RESP_OKAY, "tag reuse");
    check_page(page_p, 0, "tag reuse");
    check_page(page_q, 0, "tag reuse");
    check_chunks("tag reuse");
  endtask

  // ------------------------------------------------------------------------------------------
  // Page release
  task automatic start_release(input int tenant, input logic [HPN_W-1:0] first,
                               input logic [HPN_W-1:0] limit, input bit refuse = 0);
    release_tenant <= TENANT_W'(tenant);
    release_first  <= first;
    release_limit  <= limit;
    release_refuse <= refuse;
    release_cmd    <= 1'b1;
    @(posedge clk);
    release_cmd    <= 1'b0;
    release_refuse <= 1'b0;
    @(posedge clk);
  endtask

  task automatic wait_release();
    while (release_busy) @(posedge clk);
    wait_idle();
  endtask

  task automatic set_partition(input int tenant, input logic [HPN_W-1:0] base,
                               input logic [HPN_W-1:0] limit);
    scan_part_base[tenant]  = base;
    scan_part_limit[tenant] = limit;
    scan_tenant_en[tenant]  = 1'b1;
    release_range_on        = 1;
    release_range_first     = base;
    release_range_limit     = limit;
  endtask

  // A release turns HOT and COLD pages ZERO and frees their chunks, leaves ZERO pages and pages
  // never written alone, asks for no quota and allocates nothing
  task automatic test_release_range();
    logic [HPN_W-1:0] base;
    int pages_before;
    int irqs;
    int resvs;
    longint ptr_before;
    string what;
    what = "release range";
    base = 24'h3000;
    set_partition(2, base, base + 24'h20);
    quota[2] = usage[2];
    store_page(base + 0, 2, mixed_page(0));
    store_cold_page(base + 1, 2, mixed_page(1));
    store_page(base + 2, 2, zero_page());
    store_cold_page(base + 4, 2, mixed_page(3));
    store_page(base + 5, 2, mixed_page(2));
    store_page(base + 6, 2, mixed_page(1));
    quota[2] = usage[2];
    pages_before = released[2];
    irqs = release_irqs;
    resvs = resv_requests;
    ptr_before = next_ptr;
    start_release(2, base, base + 6);
    if (!release_busy || release_done || release_err) fail({what, ": not started"});
    wait_release();
    if (release_err || !release_done) fail({what, ": not done cleanly"});
    if (release_next != base + 6) fail({what, ": RELEASE_NEXT not at the limit"});
    if (released[2] != pages_before + 4) begin
      fail($sformatf("%s: %0d pages counted, expected 4", what, released[2] - pages_before));
    end
    if (release_irqs != irqs + 1) fail({what, ": done pulse not given once"});
    if (resv_requests != resvs || next_ptr != ptr_before) fail({what, ": quota or space taken"});
    for (int k = 0; k < 6; k++) begin
      if (entry_of(base + HPN_W'(k)) !== '0) fail($sformatf("%s: page %0d not ZERO", what, k));
      set_model(base + HPN_W'(k), zero_page());
      check_page(base + HPN_W'(k), 2, what);
    end
    if (entry_of(base + 6).ptype != PAGE_HOT) fail({what, ": a page past the limit released"});
    check_page(base + 6, 2, what);
    check_chunks(what);
    quota[2] = 0;
  endtask

  // Refused commands: a disabled tenant, a range outside the partition or empty, a command with
  // the forced refusal, and a command while a release runs, which is ignored
  task automatic test_release_refused();
    logic [HPN_W-1:0] base;
    int irqs;
    int requests;
    entry_t old_entry;
    string what;
    what = "release refused";
    base = 24'h3100;
    set_partition(1, base, base + 24'h10);
    store_page(base + 1, 1, mixed_page(2));
    old_entry = entries[base+1];
    requests = hold_order.size();
    for (int kind = 0; kind < 5; kind++) begin
      irqs = release_irqs;
      scan_tenant_en[1] = (kind != 0);
      case (kind)
        0: start_release(1, base, base + 4);
        1: start_release(1, base - 1, base + 4);
        2: start_release(1, base, base + 24'h11);
        3: start_release(1, base + 4, base + 4);
        default: start_release(1, base, base + 4, 1);
      endcase
      repeat (2) @(posedge clk);
      if (release_busy || !release_done || !release_err) begin
        fail($sformatf("%s: command %0d not refused", what, kind));
      end
      if (release_next != ((kind == 1) ? base - 1 : (kind == 3) ? base + 4 : base)) begin
        fail($sformatf("%s: RELEASE_NEXT after refusal %0d", what, kind));
      end
      if (release_irqs != irqs + 1) fail($sformatf("%s: no done pulse for %0d", what, kind));
    end
    repeat (20) @(posedge clk);
    if (hold_order.size() != requests) fail({what, ": a refused release took a hold"});
    if (entries[base+1] !== old_entry) fail({what, ": a page changed"});

    // A second command while one runs is ignored
    hold_block = 1;
    start_release(1, base + 1, base + 2);
    start_release(1, base + 5, base + 6);
    if (!release_busy || release_next != base + 1) fail({what, ": running release disturbed"});
    hold_block = 0;
    wait_release();
    if (release_err || entry_of(base + 1) !== '0) fail({what, ": the first release did not run"});
    if (hold_requests.exists(base + 5)) fail({what, ": the ignored command ran"});
    check_chunks(what);
  endtask

  // An error on a page's lookup or commit, or an err answer to its close request while the image
  // flag is set, stops the release on that page: the pages below are released, it and the pages
  // above are not, and the job counts as an aborted job
  task automatic test_release_error(input int phase);
    logic [HPN_W-1:0] base;
    entry_t kept[3];
    int errs;
    int jobs;
    int pages_before;
    int requests;
    string what;
    what = $sformatf("release error %0d", phase);
    base = 24'h3200 + HPN_W'(16 * phase);
    set_partition(3, base, base + 24'h10);
    store_page(base + 0, 3, mixed_page(0));
    store_cold_page(base + 1, 3, mixed_page(1));
    store_page(base + 2, 3, mixed_page(2));
    for (int k = 0; k < 3; k++) kept[k] = entries[base+HPN_W'(k)];
    errs = mig_errs;
    jobs = job_errors[3];
    pages_before = released[3];
    requests = close_requests;
    start_release(3, base, base + 3);
    while (!hold_requests.exists(base + 1)) @(posedge clk);
    case (phase)
      0: lookup_err_armed = 1;
      1: commit_err_armed = 1;
      default: begin
        image_flag = 1;
        close_err  = 1;
      end
    endcase
    wait_release();
    if (phase == 2) begin
      if (close_requests != requests + 1) fail({what, ": not one close request"});
      if (!image_flag) fail({what, ": the image flag was cleared"});
      image_flag = 0;
      close_err  = 0;
    end
    if (!release_done || !release_err) fail({what, ": the release did not stop with an error"});
    if (release_next != base + 1) fail({what, ": RELEASE_NEXT does not name the failed page"});
    if (mig_errs != errs + 1 || job_errors[3] != jobs + 1) fail({what, ": error not reported"});
    if (released[3] != pages_before + 1) fail({what, ": released pages miscounted"});
    if (entry_of(base) !== '0) fail({what, ": the page below was not released"});
    if (entries[base+1] !== kept[1] || entries[base+2] !== kept[2]) begin
      fail({what, ": the failed page or the one above changed"});
    end
    if (hold_requests.exists(base + 2)) fail({what, ": the release went on past the error"});
    check_chunks(what);
  endtask

  // Parks on a page under release. A read and a write parked on a COLD page before the release
  // are served by the promotion, whose hold is older, and the release then frees what it
  // committed. A read and a write parked while the release holds its page run after it: the
  // read sees zeros and the write lays the page out again.
  task automatic test_release_parks();
    logic [HPN_W-1:0] base;
    line_t lines[$];
    logic [STRB_W-1:0] masks[$];
    int tags[$];
    int released_before;
    string what;
    what = "release with parks";
    base = 24'h3300;
    set_partition(0, base, base + 24'h10);
    store_cold_page(base, 0, mixed_page(2));
    store_page(base + 1, 0, mixed_page(3));
    released_before = released[0];
    hold_block = 1;
    lines = '{rep8_line()};
    masks = '{'1};
    tags.push_back(park_write(base, 0, 5, lines, masks));
    tags.push_back(park_read(base, 0, 20, 2));
    repeat (10) @(posedge clk);
    start_release(0, base, base + 2);
    repeat (10) @(posedge clk);
    hold_block = 0;
    while (!(holds[0].granted && holds[0].hpn == base + 1) &&
           !(holds[1].granted && holds[1].hpn == base + 1)) @(posedge clk);
    hold_block = 1;
    repeat (4) @(posedge clk);
    set_model(base + 1, zero_page());
    lines = '{b8d1_line()};
    tags.push_back(park_write(base + 1, 0, 7, lines, masks));
    expect_write(base + 1, 7, lines, masks);
    tags.push_back(park_read(base + 1, 0, 30, 1));
    repeat (10) @(posedge clk);
    hold_block = 0;
    wait_release();
    wait_done(tags);
    wait_idle();
    foreach (tags[k]) check_resp(tags[k], RESP_OKAY, what);
    if (entry_of(base) !== '0) fail({what, ": the promoted page was not released"});
    set_model(base, zero_page());
    check_page(base, 0, what);
    check_page(base + 1, 0, what);
    if (released[0] != released_before + 2) fail({what, ": released pages miscounted"});
    check_chunks(what);
  endtask

  // Pause during a release: the running page's job ends, the walk waits with the unit idle, and
  // goes on after the pause
  task automatic test_release_pause();
    logic [HPN_W-1:0] base;
    string what;
    what = "release paused";
    base = 24'h3400;
    set_partition(1, base, base + 24'h10);
    for (int k = 0; k < 4; k++) store_page(base + HPN_W'(k), 1, mixed_page(k));
    start_release(1, base, base + 4);
    while (!hold_requests.exists(base + 1)) @(posedge clk);
    pause = 1'b1;
    while (!idle) @(posedge clk);
    repeat (40) @(posedge clk);
    if (!idle || !release_busy) fail({what, ": not idle and waiting while paused"});
    if (hold_requests.exists(base + 3)) fail({what, ": the release ran on while paused"});
    if (entry_of(base) !== '0) fail({what, ": the first page was not released"});
    pause = 1'b0;
    wait_release();
    for (int k = 0; k < 4; k++) begin
      if (entry_of(base + HPN_W'(k)) !== '0) fail($sformatf("%s: page %0d kept", what, k));
    end
    if (release_err) fail({what, ": error"});
    check_chunks(what);
  endtask

  // Parks offered every cycle to a full queue while a release page waits at the demotion
  // input: at most one park is taken into the queue while the release is offered
  int release_passed = 0;

  always @(posedge clk) begin
    if (rst_n && park_valid && park_ready && u_dut.release_valid) release_passed++;
  end

  task automatic test_release_under_parks();
    logic [HPN_W-1:0] base;
    line_t lines[$];
    logic [STRB_W-1:0] masks[$];
    int tags[$];
    string what;
    what = "release under parks";
    base = 24'h3500;
    set_partition(1, base, base + 24'h10);
    store_page(base, 1, mixed_page(2));
    hold_block = 1;
    lines = '{rep8_line()};
    masks = '{'1};
    for (int p = 0; p < 40; p++) begin
      store_page(24'h3600 + HPN_W'(p), p % 4, zero_page());
      tags.push_back(park_write(24'h3600 + HPN_W'(p), p % 4, p % 64, lines, masks));
      expect_write(24'h3600 + HPN_W'(p), p % 64, lines, masks);
    end
    repeat (40) @(posedge clk);
    start_release(1, base, base + 1);
    repeat (20) @(posedge clk);
    if (!u_dut.release_valid) fail({what, ": the release got into a full queue"});
    release_passed = 0;
    hold_block = 0;
    while (u_dut.release_valid && park_q.size() > 0) @(posedge clk);
    if (u_dut.release_valid) fail({what, ": the release waited until the parks stopped"});
    if (release_passed > 1) begin
      fail($sformatf("%s: %0d parks taken while the release waited, at most 1 expected", what,
                     release_passed));
    end
    wait_release();
    wait_done(tags);
    wait_idle();
    if (release_err) fail({what, ": error"});
    foreach (tags[k]) check_resp(tags[k], RESP_OKAY, what);
    if (entry_of(base) !== '0) fail({what, ": the page was not released"});
    set_model(base, zero_page());
    check_page(base, 1, what);
    for (int p = 0; p < 40; p++) check_page(24'h3600 + HPN_W'(p), p % 4, what);
    check_chunks(what);
  endtask

  // Four demotions fill their share of the queue and a fifth waits at the port: a release is
  // still taken into the queue
  task automatic test_release_behind_demotions();
    logic [HPN_W-1:0] base;
    int count_before;
    string what;
    what = "release behind demotions";
    base = 24'h3700;
    set_partition(0, base, base + 24'h10);
    store_page(base, 0, mixed_page(1));
    count_before = demotions[3];
    pause = 1'b1;
    for (int p = 0; p < 5; p++) begin
      store_page(24'h3800 + HPN_W'(p), 3, mixed_page(p));
      push_demote(24'h3800 + HPN_W'(p), 3);
    end
    repeat (30) @(posedge clk);
    if (demote_q.size() != 0 || !demote_valid) fail({what, ": not one demotion at the port"});
    start_release(0, base, base + 1);
    repeat (30) @(posedge clk);
    if (u_dut.release_valid) fail({what, ": the release waits behind the demotions"});
    pause = 1'b0;
    wait_release();
    while (demotions[3] != count_before + 5) @(posedge clk);
    wait_idle();
    if (release_err) fail({what, ": error"});
    if (entry_of(base) !== '0) fail({what, ": the page was not released"});
    set_model(base, zero_page());
    check_page(base, 0, what);
    for (int p = 0; p < 5; p++) check_cold_page(24'h3800 + HPN_W'(p), 3, what);
    check_chunks(what);
  endtask

  task automatic test_release();
    test_release_range();
    test_release_refused();
    for (int phase = 0; phase < 3; phase++) test_release_error(phase);
    test_release_parks();
    test_release_pause();
    test_release_under_parks();
    test_release_behind_demotions();
    scan_tenant_en   = '0;
    release_range_on = 0;
  endtask

  // ------------------------------------------------------------------------------------------
  // Closing the control block before a commit
  task automatic wait_close_request(input int requests, input string what);
    for (int wait_cycles = 0; close_requests == requests; wait_cycles++) begin
      if (wait_cycles == 5000) begin
        fail({what, ": no close request"});
        return;
      end
      @(posedge clk);
    end
  endtask

  // With the image flag set, a release closes the control block before it commits a page that
  // holds chunks, and nothing is committed or freed while the answer is held. A COLD page of empty
  // blocks frees nothing and is released without a close, and once the block is closed the
  // later pages send none.
  task automatic test_close_release();
    logic [HPN_W-1:0] base;
    entry_t held_entry;
    int requests;
    int pages_before;
    string what;
    what = "close of a release";
    base = 24'h3a00;
    set_partition(2, base, base + 24'h10);
    store_cold_page(base, 2, zero_page());
    store_page(base + 1, 2, mixed_page(1));
    store_cold_page(base + 2, 2, mixed_page(2));
    held_entry = entries[base+1];
    pages_before = released[2];
    requests = close_requests;
    image_flag = 1;
    close_hold = 1;
    start_release(2, base, base + 3);
    wait_close_request(requests, what);
    if (entry_of(base) !== '0) fail({what, ": a page of empty blocks not released before the close"});
    repeat (200) @(posedge clk);
    if (entries[base+1] !== held_entry) fail({what, ": committed before the close was answered"});
    if (!live.exists(longint'(held_entry.layout.hot.chunk_ptr))) begin
      fail({what, ": a chunk freed before the close was answered"});
    end
    close_hold = 0;
    wait_release();
    if (close_requests != requests + 1) begin
      fail($sformatf("%s: %0d close requests, expected 1", what, close_requests - requests));
    end
    if (release_err || !release_done) fail({what, ": not done cleanly"});
    if (image_flag) fail({what, ": the close left the image flag set"});
    if (released[2] != pages_before + 3) fail({what, ": released pages miscounted"});
    for (int k = 0; k < 3; k++) begin
      if (entry_of(base + HPN_W'(k)) !== '0) fail($sformatf("%s: page %0d not ZERO", what, k));
      set_model(base + HPN_W'(k), zero_page());
      check_page(base + HPN_W'(k), 2, what);
    end
    check_chunks(what);
    scan_tenant_en   = '0;
    release_range_on = 0;
  endtask

  // The demotion of a HOT page whose lines are all zero allocates nothing, and with the image
  // flag set it commits its COLD entry only after an ok answer to its close request
  task automatic test_close_zero_demotion(input int phase);
    logic [HPN_W-1:0] hpn;
    entry_t old_entry;
    int requests;
    int count_before;
    int before_demotions;
    int errs;
    int jobs;
    string what;
    what = $sformatf("close of an all-zero demotion %0d", phase);
    hpn = 24'h1c00 + HPN_W'(phase);
    store_page(hpn, 1, mixed_page(phase));
    entries[hpn].zero_map = '1;
    set_model(hpn, zero_page());
    old_entry = entries[hpn];
    count_before = demotions[1] + demo_abandoned[1] + job_errors[1];
    before_demotions = demotions[1];
    errs = mig_errs;
    jobs = job_errors[1];
    requests = close_requests;
    image_flag = 1;
    close_hold = 1;
    close_err = (phase == 1);
    push_demote(hpn, 1);
    wait_close_request(requests, what);
    repeat (200) @(posedge clk);
    if (entries[hpn] !== old_entry) fail({what, ": committed before the close was answered"});
    close_hold = 0;
    wait_demotion_end(1, count_before);
    close_err = 0;
    if (phase == 0) begin
      if (demotions[1] != before_demotions + 1) fail({what, ": demotion not counted"});
      check_cold_page(hpn, 1, what);
    end else begin
      if (mig_errs != errs + 1 || job_errors[1] != jobs + 1) fail({what, ": error not reported"});
      if (demotions[1] != before_demotions) fail({what, ": counted as a demotion"});
      if (entries[hpn] !== old_entry) fail({what, ": entry changed"});
    end
    image_flag = 0;
    check_chunks(what);
  endtask

  // A promotion whose parked writes zero the page's only nonzero lines makes it ZERO without
  // an allocation. With the image flag set it commits only after an ok answer to its close
  // request, and an err answer completes the write with SLVERR and leaves the page COLD. A COLD
  // page of empty blocks frees nothing, so its promotion to ZERO sends no close (phase 2).
  task automatic test_close_promote_zero(input int phase);
    page_t page;
    line_t lines[$];
    logic [STRB_W-1:0] masks[$];
    logic [HPN_W-1:0] hpn;
    entry_t old_entry;
    int tag;
    int requests;
    int errs;
    int jobs;
    int before_memory;
    int before_promotions;
    string what;
    what = $sformatf("close of a promotion to ZERO %0d", phase);
    hpn = 24'h1c10 + HPN_W'(phase);
    page = zero_page();
    if (phase != 2) begin
      page[9] = random_line();
      page[10] = b8d1_line();
    end
    store_cold_page(hpn, 3, page);
    old_entry = entries[hpn];
    errs = mig_errs;
    jobs = job_errors[3];
    before_memory = err_memory[3];
    before_promotions = promotions[3];
    requests = close_requests;
    image_flag = 1;
    close_hold = 1;
    close_err = (phase == 1);
    lines = '{'0, '0};
    masks = '{'1, '1};
    tag = park_write(hpn, 3, 9, lines, masks);
    if (phase != 1) expect_write(hpn, 9, lines, masks);
    if (phase != 2) begin
      wait_close_request(requests, what);
      repeat (200) @(posedge clk);
      if (entries[hpn] !== old_entry) fail({what, ": committed before the close was answered"});
      if (done_resp.exists(tag)) fail({what, ": the write completed before the close was answered"});
      close_hold = 0;
    end
    wait_done('{tag});
    wait_idle();
    close_hold = 0;
    close_err = 0;
    if (phase == 1) begin
      check_resp(tag, RESP_SLVERR, what);
      if (entries[hpn] !== old_entry) fail({what, ": entry changed"});
      if (mig_errs != errs + 1 || job_errors[3] != jobs + 1) fail({what, ": error not reported"});
      if (err_memory[3] != before_memory + 1) fail({what, ": memory error not counted"});
      check_cold_page(hpn, 3, what);
    end else begin
      check_resp(tag, RESP_OKAY, what);
      if (entries[hpn] !== '0) fail({what, ": entry is not the all-zero entry"});
      if (promotions[3] != before_promotions + 1) fail({what, ": promotion not counted"});
      check_page(hpn, 3, what);
    end
    if (phase == 2) begin
      if (close_requests != requests) fail({what, ": a close request for a page without chunks"});
      if (!image_flag) fail({what, ": the image flag was cleared"});
    end
    image_flag = 0;
    check_chunks(what);
  endtask

  task automatic test_close();
    test_close_release();
    for (int phase = 0; phase < 2; phase++) test_close_zero_demotion(phase);
    for (int phase = 0; phase < 3; phase++) test_close_promote_zero(phase);
  endtask

  task automatic test_cold();
    for (int kind = 0; kind < 4; kind++) test_promote(24'h1100 + HPN_W'(kind), kind, kind);
    test_promote_raw(24'h1104, 1);
    test_promote_skipped();
    test_promote_alloc_error();
    test_tag_reuse();
    for (int phase = 0; phase < 5; phase++) test_promote_error(phase);
    test_demote(24'h1400, 3, 0);
    test_demote(24'h1401, 0, 0);
    test_demote(24'h1402, 2, 1);
    test_demote_at_quota();
    for (int phase = 0; phase < 3; phase++) test_demote_waiting(phase);
    for (int phase = 0; phase < 4; phase++) test_demote_error(phase);
    test_relayout_behind_demotion();
    test_demote_one_buffer();
    test_demote_cap();
    test_flush_during_job(0);
    test_flush_during_job(1);
    test_scan_demotions();
  endtask

  initial begin
    pause = 1'b0;
    foreach (quota[t]) quota[t] = 0;
    foreach (usage[t]) usage[t] = 0;
    foreach (wbuf_next[t]) wbuf_next[t] = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    test_relayout();
    test_tie();
    test_zero_first_write();
    test_becomes_zero();
    test_merge_two();
    test_both_buffers();
    test_quota();
    test_no_space();
    test_alloc_error();
    for (int phase = 0; phase < 4; phase++) test_error(phase);
    test_decode_fault();
    test_start_order();
    test_pause();
    test_queue_full();
    test_random(24'hA00, 40);
    ready_pct = 30;
    for (int phase = 0; phase < 4; phase++) test_error(phase + 4);
    test_random(24'hB00, 20);
    ready_pct = 70;
    test_cold();
    test_release();
    test_close();
    test_reset(0);
    test_reset(1);
    test_release_reset();
    $display("tb_migrate: %0d cycles", cycle);
    if (errors == 0) $display("tb_migrate PASSED");
    else $display("tb_migrate FAILED with %0d errors", errors);
    $finish;
  end

endmodule
