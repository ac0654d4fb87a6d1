// Self-checking testbench of the allocator against a buddy model of its own
module tb_alloc;
  import imc_pkg::*;

  localparam int NUM_LISTS = 25;
  localparam int SHARED_LIST = 24;
  localparam logic [DRAM_ADDR_W-1:12] REC_BASE = 23'h2_0000;
  localparam logic [DRAM_ADDR_W-1:12] CTRL_BASE = 23'h2_8000;
  localparam logic [DRAM_ADDR_W-1:12] DATA_BASE = 23'h2_8001;
  localparam logic [DRAM_ADDR_W-1:12] MOVED_BASE = 23'h2_7FFF;
  localparam logic [31:0] MAGIC = 32'h4143_4D49;
  localparam longint WATCHDOG_CYCLES = 20_000_000;

  logic clk;
  logic rst_n;

  // DUT ports
  logic alloc_valid;
  logic alloc_ready;
  alloc_req_t alloc_req;
  logic alloc_rsp_valid;
  alloc_rsp_t alloc_rsp;
  logic free_valid;
  logic free_ready;
  free_req_t free_req;
  logic resv_valid;
  logic resv_ready;
  resv_req_t resv_req;
  logic resv_rsp_valid;
  logic resv_rsp_ok;
  logic [JOB_W-1:0] resv_rsp_job;
  logic resv_end_valid;
  logic [JOB_W-1:0] resv_end_job;
  logic mem_rd_valid;
  logic mem_rd_ready;
  mem_req_t mem_rd;
  logic mem_rdata_valid;
  mem_rdata_t mem_rdata;
  logic mem_wr_valid;
  logic mem_wr_ready;
  mem_req_t mem_wr;
  logic mem_wdata_valid;
  logic mem_wdata_ready;
  mem_wdata_t mem_wdata;
  logic mem_b_valid;
  mem_bresp_t mem_b;
  logic [DRAM_ADDR_W:12] data_limit;
  logic [NUM_TENANTS-1:0][USAGE_W-1:0] quota;
  logic init_start;
  logic init_done;
  logic restore_start;
  logic restore_done;
  logic restore_err;
  logic flush_start;
  logic flush_done;
  logic idle;
  logic meta_err;
  logic fenced;
  logic [DRAM_ADDR_W:0] free_bytes;
  logic [NUM_TENANTS-1:0][USAGE_W-1:0] usage;
  logic [NUM_TENANTS-1:0] cnt_quota_refusal;
  logic [DRAM_ADDR_W:0] free_wmark;
  logic [NUM_TENANTS-1:0][USAGE_W-1:0] usage_wmark;
  logic [NUM_TENANTS-1:0][USAGE_W-1:0] chunk_bytes;
  logic low_space;
  logic [NUM_TENANTS-1:0] usage_over;
  logic [DRAM_ADDR_W-1:12] ctrl_base_in;

  // First allocator write after each flush
  bit first_write_seen;
  logic [DRAM_ADDR_W-1:0] first_write_addr;
  logic [TENANT_W-1:0] first_write_tenant;
  logic [DATA_W-1:0] first_write_data;

  // Reference model
  logic [CHUNK_PTR_W-1:0] model_list[NUM_LISTS][$];
  int model_frontier;
  longint model_free_bytes;
  longint model_usage[NUM_TENANTS];
  int unit_owner[logic [CHUNK_PTR_W-1:0]];
  int frame_tenant[int];
  bit model_resv_live[NUM_JOBS];
  int model_resv_tenant[NUM_JOBS];
  longint model_resv_bytes[NUM_JOBS];
  // Buddies the model expects to be unlinked, by header beat, with their size in beats
  int merged_buddy[logic [CHUNK_PTR_W-1:0]];
  // Free chunks whose record bit was never written, because their free could not read the record
  bit unmarked[logic [CHUNK_PTR_W-1:0]];
  // Fence after an error B, until init
  bit model_fenced;
  // Beats the allocator read since the last clear, to tell how far a fenced merge went
  bit beats_read[logic [CHUNK_PTR_W-1:0]];
  int record_writes;

  // Model as at the last flush, for a restore of that image
  logic [CHUNK_PTR_W-1:0] saved_list[NUM_LISTS][$];
  int saved_frontier;
  longint saved_free_bytes;
  longint saved_usage[NUM_TENANTS];
  int saved_unit_owner[logic [CHUNK_PTR_W-1:0]];
  int saved_frame_tenant[int];
  bit saved_unmarked[logic [CHUNK_PTR_W-1:0]];

  typedef struct {
    logic [CHUNK_PTR_W-1:0] ptr;
    int tenant;
    int cclass;
  } chunk_t;
  chunk_t     owned            [          $];
  chunk_t     saved_owned      [          $];

  // Bookkeeping
  longint     cycle;
  int         errors;
  int         allocs_ok;
  int         allocs_refused;
  int         frees_done;
  int         splits_seen;
  int         merges_seen;
  int         frames_returned;
  int         resv_checked;
  int         forced_job;
  int         meta_errs_seen;
  int         refusals_seen    [NUM_TENANTS];
  alloc_rsp_t rsp_queue        [          $];
  logic       resv_rsp_seen;
  logic       resv_rsp_ok_seen;
  int         current_class;
  bit         checking_handout;
  logic       rst_q;

  initial clk = 1'b0;
  always #1.5625 clk = ~clk;

  imc_alloc u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_alloc_valid      (alloc_valid),
      .o_alloc_ready      (alloc_ready),
      .i_alloc            (alloc_req),
      .o_alloc_rsp_valid  (alloc_rsp_valid),
      .o_alloc_rsp        (alloc_rsp),
      .i_free_valid       (free_valid),
      .o_free_ready       (free_ready),
      .i_free             (free_req),
      .i_resv_valid       (resv_valid),
      .o_resv_ready       (resv_ready),
      .i_resv             (resv_req),
      .o_resv_rsp_valid   (resv_rsp_valid),
      .o_resv_rsp_ok      (resv_rsp_ok),
      .o_resv_rsp_job     (resv_rsp_job),
      .i_resv_end_valid   (resv_end_valid),
      .i_resv_end_job     (resv_end_job),
      .o_mem_rd_valid     (mem_rd_valid),
      .i_mem_rd_ready     (mem_rd_ready),
      .o_mem_rd           (mem_rd),
      .i_mem_rdata_valid  (mem_rdata_valid),
      .i_mem_rdata        (mem_rdata),
      .o_mem_wr_valid     (mem_wr_valid),
      .i_mem_wr_ready     (mem_wr_ready),
      .o_mem_wr           (mem_wr),
      .o_mem_wdata_valid  (mem_wdata_valid),
      .i_mem_wdata_ready  (mem_wdata_ready),
      .o_mem_wdata        (mem_wdata),
      .i_mem_b_valid      (mem_b_valid),
      .i_mem_b            (mem_b),
      .i_rec_base         (REC_BASE),
      .i_ctrl_base        (ctrl_base_in),
      .i_data_base        (DATA_BASE),
      .i_data_limit       (data_limit),
      .i_quota            (quota),
      .i_free_wmark       (free_wmark),
      .i_usage_wmark      (usage_wmark),
      .i_init_start       (init_start),
      .o_init_done        (init_done),
      .i_restore_start    (restore_start),
      .o_restore_done     (restore_done),
      .o_restore_err      (restore_err),
      .i_flush_start      (flush_start),
      .o_flush_done       (flush_done),
      .o_idle             (idle),
      .o_meta_err         (meta_err),
      .o_fenced           (fenced),
      .o_free_bytes       (free_bytes),
      .o_usage            (usage),
      .o_chunk_bytes      (chunk_bytes),
      .o_cnt_quota_refusal(cnt_quota_refusal),
      .o_low_space        (low_space),
      .o_usage_over       (usage_over)
  );

  alloc_dram_model u_dram (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_rd_valid   (mem_rd_valid),
      .o_rd_ready   (mem_rd_ready),
      .i_rd         (mem_rd),
      .o_rdata_valid(mem_rdata_valid),
      .o_rdata      (mem_rdata),
      .i_wr_valid   (mem_wr_valid),
      .o_wr_ready   (mem_wr_ready),
      .i_wr         (mem_wr),
      .i_wdata_valid(mem_wdata_valid),
      .o_wdata_ready(mem_wdata_ready),
      .i_wdata      (mem_wdata),
      .o_b_valid    (mem_b_valid),
      .o_b          (mem_b)
  );

  // Helpers
  function automatic int list_of(input int tenant, input int cclass);
    return (cclass == 6) ? SHARED_LIST : tenant * 6 + cclass;
  endfunction

  function automatic int frames_total();
    return int'(data_limit) - int'(DATA_BASE);
  endfunction

  function automatic logic [CHUNK_PTR_W-1:0] record_beat(input logic [CHUNK_PTR_W-1:0] ptr);
    int frame;
    frame = int'(ptr >> 6) - int'(DATA_BASE);
    return {REC_BASE, 6'd0} + CHUNK_PTR_W'(frame / 4);
  endfunction

  function automatic void fail(input string message);
    $error("%0d: %s", cycle, message);
    errors++;
  endfunction

  // Model
  function automatic void model_init();
    for (int list = 0; list < NUM_LISTS; list++) begin
      model_list[list].delete();
    end
    model_frontier   = 0;
    model_free_bytes = longint'(frames_total()) * 4096;
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
      model_usage[tenant] = 0;
    end
    unit_owner.delete();
    frame_tenant.delete();
    owned.delete();
    merged_buddy.delete();
    unmarked.delete();
    model_fenced = 1'b0;
    for (int job = 0; job < NUM_JOBS; job++) begin
      model_resv_live[job]  = 1'b0;
      model_resv_bytes[job] = 0;
    end
  endfunction

  function automatic void model_save();
    for (int list = 0; list < NUM_LISTS; list++) saved_list[list] = model_list[list];
    saved_frontier     = model_frontier;
    saved_free_bytes   = model_free_bytes;
    saved_usage        = model_usage;
    saved_unit_owner   = unit_owner;
    saved_frame_tenant = frame_tenant;
    saved_unmarked     = unmarked;
    saved_owned        = owned;
  endfunction

  function automatic void model_load();
    for (int list = 0; list < NUM_LISTS; list++) model_list[list] = saved_list[list];
    model_frontier   = saved_frontier;
    model_free_bytes = saved_free_bytes;
    model_usage      = saved_usage;
    unit_owner       = saved_unit_owner;
    frame_tenant     = saved_frame_tenant;
    unmarked         = saved_unmarked;
    owned            = saved_owned;
    merged_buddy.delete();
    model_fenced = 1'b0;
  endfunction

  // Charge: 4 KB for every frame in which the tenant holds a chunk or has one on its own lists
  function automatic longint model_charge(input int tenant);
    bit frames[longint];
    foreach (unit_owner[unit]) begin
      if (unit_owner[unit] == tenant) frames[longint'(unit>>6)] = 1'b1;
    end
    for (int cclass = 0; cclass < 6; cclass++) begin
      for (
          int position = 0; position < model_list[list_of(tenant, cclass)].size(); position++
      ) begin
        frames[longint'(model_list[list_of(tenant, cclass)][position]>>6)] = 1'b1;
      end
    end
    return 64'(frames.num()) * 4096;
  endfunction

  function automatic longint model_free_frame_bytes();
    return (longint'(model_list[SHARED_LIST].size()) + longint'(frames_total()) -
            longint'(model_frontier)) * 4096;
  endfunction

  // Reservation rule: growth rounded up to whole frames, or nothing for one chunk that a free
  // chunk of the tenant's own can serve while no other job of the tenant holds a reservation
  function automatic bit model_reserve(input int job, input int tenant, input longint grow);
    longint frames_grow;
    longint others;
    longint charge;
    longint limit;
    bit others_live;
    bit own;
    frames_grow = ((grow + 4095) / 4096) * 4096;
    others = 0;
    others_live = 1'b0;
    own = 1'b0;
    charge = model_charge(tenant);
    limit = longint'(quota[tenant]);
    for (int other = 0; other < NUM_JOBS; other++) begin
      if (model_resv_live[other] && model_resv_tenant[other] == tenant) begin
        others += model_resv_bytes[other];
        others_live = 1'b1;
      end
    end
    for (int cclass = 0; cclass < 6; cclass++) begin
      if (grow == (64 << cclass)) begin
        for (int larger = cclass; larger < 6; larger++) begin
          if (model_list[list_of(tenant, larger)].size() != 0) own = 1'b1;
        end
      end
    end
    model_resv_tenant[job] = tenant;
    if (grow == 0) begin
      model_resv_bytes[job] = 0;
    end else if (own && !others_live && (limit == 0 || charge <= limit)) begin
      model_resv_bytes[job] = 0;
    end else if (limit == 0 || charge + others + frames_grow <= limit) begin
      model_resv_bytes[job] = frames_grow;
    end else begin
      return 1'b0;
    end
    model_resv_live[job] = 1'b1;
    return 1'b1;
  endfunction

  function automatic bit model_alloc(input int tenant, input int cclass, input int job,
                                     output logic [CHUNK_PTR_W-1:0] ptr);
    int source;
    int source_class;
    source = -1;
    source_class = cclass;
    if (model_fenced) begin
      ptr = '0;
      return 1'b0;
    end
    if (cclass < 6 && model_list[list_of(tenant, cclass)].size() != 0) begin
      source = list_of(tenant, cclass);
    end else begin
      for (int larger = cclass + 1; larger < 6 && source < 0; larger++) begin
        if (model_list[list_of(tenant, larger)].size() != 0) begin
          source = list_of(tenant, larger);
          source_class = larger;
        end
      end
      if (source < 0 && model_list[SHARED_LIST].size() != 0) begin
        source = SHARED_LIST;
        source_class = 6;
      end
    end
    if (source >= 0) begin
      ptr = model_list[source].pop_front();
      unmarked.delete(ptr);
    end else if (model_frontier < frames_total()) begin
      ptr = CHUNK_PTR_W'(int'(DATA_BASE) + model_frontier) << 6;
      model_frontier++;
      source_class = 6;
    end else begin
      ptr = '0;
      return 1'b0;
    end
    if (source_class > cclass) begin
      splits_seen++;
    end
    // A frame taken from the shared list or the frontier comes out of the job's reservation
    if (source < 0 || source == SHARED_LIST) begin
      if (model_resv_live[job] && model_resv_tenant[job] == tenant) begin
        model_resv_bytes[job] = (model_resv_bytes[job] > 4096) ? model_resv_bytes[job] - 4096 : 0;
      end
    end
    for (int half = source_class - 1; half >= cclass; half--) begin
      model_list[list_of(tenant, half)].push_front(ptr | (CHUNK_PTR_W'(1) << half));
    end
    model_usage[tenant] += 64 << cclass;
    model_free_bytes -= 64 << cclass;
    return 1'b1;
  endfunction

  // A free merges with its buddy while the buddy is on the tenant's list of the same class and
  // marked in its record. Without merge the record was not read, so the chunk stays unmarked, and
  // a failed header read of the buddy at stop_at ends the merge there.
  function automatic void model_free(input chunk_t chunk, input bit merge = 1'b1,
                                     input logic [CHUNK_PTR_W-1:0] stop_at = '0);
    logic [CHUNK_PTR_W-1:0] ptr;
    logic [CHUNK_PTR_W-1:0] buddy;
    int cclass;
    int list;
    int position;
    ptr = chunk.ptr;
    cclass = chunk.cclass;
    if (model_fenced) merge = 1'b0;
    while (merge && cclass < 6) begin
      buddy = ptr ^ (CHUNK_PTR_W'(1) << cclass);
      if (buddy == stop_at || unmarked.exists(buddy)) break;
      list = list_of(chunk.tenant, cclass);
      position = -1;
      for (int index = 0; index < model_list[list].size(); index++) begin
        if (model_list[list][index] == buddy) position = index;
      end
      if (position < 0) break;
      model_list[list].delete(position);
      merged_buddy[buddy] = 1 << cclass;
      merges_seen++;
      ptr = ptr & ~(CHUNK_PTR_W'(1) << cclass);
      cclass++;
    end
    if (cclass == 6 && chunk.cclass < 6) begin
      // The whole frame is shared again and may be split for any tenant
      frames_returned++;
      frame_tenant.delete(int'(ptr >> 6));
    end
    model_list[list_of(chunk.tenant, cclass)].push_front(ptr);
    if (!merge) unmarked[ptr] = 1'b1;
    model_usage[chunk.tenant] -= 64 << chunk.cclass;
    model_free_bytes += 64 << chunk.cclass;
  endfunction

  // Ownership checks on a chunk handed out
  function automatic void take_chunk(input chunk_t chunk);
    int frame;
    if ((chunk.ptr >> 6) < CHUNK_PTR_W'(DATA_BASE) || (chunk.ptr >> 6) >= CHUNK_PTR_W'(data_limit)) begin
      fail($sformatf("chunk %h outside the data area", chunk.ptr));
    end
    if ((chunk.ptr & ((CHUNK_PTR_W'(1) << chunk.cclass) - 1)) != 0) begin
      fail($sformatf("chunk %h of class %0d not aligned", chunk.ptr, chunk.cclass));
    end
    for (int unit = 0; unit < (1 << chunk.cclass); unit++) begin
      if (unit_owner.exists(chunk.ptr + CHUNK_PTR_W'(unit))) begin
        fail($sformatf(
             "chunk %h: 64 B unit %0d already owned by tenant %0d",
             chunk.ptr,
             unit,
             unit_owner[chunk.ptr+CHUNK_PTR_W'(unit)]
             ));
      end
      unit_owner[chunk.ptr+CHUNK_PTR_W'(unit)] = chunk.tenant;
    end
    frame = int'(chunk.ptr >> 6);
    if (chunk.cclass == 6) begin
      frame_tenant.delete(frame);
    end else if (frame_tenant.exists(frame) && frame_tenant[frame] != chunk.tenant) begin
      fail($sformatf(
           "frame %h of tenant %0d serves tenant %0d", frame, frame_tenant[frame], chunk.tenant));
    end else begin
      frame_tenant[frame] = chunk.tenant;
    end
    owned.push_back(chunk);
  endfunction

  // Responses and hand-out ordering, seen at the DUT outputs
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no end after %0d cycles", cycle);
    end
    if (rst_n && alloc_rsp_valid) begin
      rsp_queue.push_back(alloc_rsp);
      if (alloc_rsp.ok && checking_handout) begin
        if (u_dram.pending_in(alloc_rsp.ptr, CHUNK_PTR_W'(1) << current_class) != 0) begin
          fail($sformatf("chunk %h handed out with a write into it outstanding", alloc_rsp.ptr));
          u_dram.dump();
        end
        if (u_dram.pending_on(record_beat(alloc_rsp.ptr)) != 0) begin
          fail($sformatf("chunk %h handed out with its record write outstanding", alloc_rsp.ptr));
        end
      end
    end
    // A buddy is unlinked only with no write into it outstanding
    if (rst_n && mem_rd_valid && mem_rd_ready && merged_buddy.exists(
            CHUNK_PTR_W'(mem_rd.addr >> 6)
        )) begin
      if (u_dram.pending_in(
              CHUNK_PTR_W'(mem_rd.addr >> 6),
              CHUNK_PTR_W'(merged_buddy[CHUNK_PTR_W'(mem_rd.addr>>6)])
          ) != 0) begin
        fail($sformatf(
             "buddy %h read for unlinking with a write into it outstanding", mem_rd.addr >> 6));
      end
      merged_buddy.delete(CHUNK_PTR_W'(mem_rd.addr >> 6));
    end
    // The control block is written only after every other write has its B
    if (rst_n && mem_wr_valid && mem_wr_ready && mem_wr.addr[DRAM_ADDR_W-1:12] == CTRL_BASE &&
        u_dram.pending_outside(
            {CTRL_BASE, 6'd0}, 64
        ) != 0) begin
      fail("control block written with other writes outstanding");
    end
    // Nothing outside the control block is written, and no chunk handed out, while DRAM holds
    // a restorable image
    if (rst_n && mem_wr_valid && mem_wr_ready &&
        mem_wr.addr[DRAM_ADDR_W-1:12] != CTRL_BASE && mem_wr.addr[DRAM_ADDR_W-1:12] != MOVED_BASE &&
        u_dram.peek({CTRL_BASE, 6'd0}) [31:0] == MAGIC) begin
      fail($sformatf("write to %h while the control block holds a valid magic word", mem_wr.addr));
    end
    if (rst_n && alloc_rsp_valid && alloc_rsp.ok && u_dram.peek({CTRL_BASE, 6'd0}) [31:0] == MAGIC) begin
      fail("chunk handed out while the control block holds a valid magic word");
    end
    if (rst_n && flush_done) begin
      first_write_seen = 1'b0;
    end else if (rst_n && mem_wr_valid && mem_wr_ready && !first_write_seen) begin
      first_write_seen   = 1'b1;
      first_write_addr   = mem_wr.addr;
      first_write_tenant = mem_wr.tenant;
    end
    if (rst_n && meta_err) begin
      meta_errs_seen++;
    end
    if (rst_n && mem_rd_valid && mem_rd_ready) begin
      beats_read[CHUNK_PTR_W'(mem_rd.addr>>6)] = 1'b1;
    end
    if (rst_n && mem_wr_valid && mem_wr_ready && mem_wr.addr[DRAM_ADDR_W-1:12] >= REC_BASE &&
        mem_wr.addr[DRAM_ADDR_W-1:12] < CTRL_BASE) begin
      record_writes++;
    end
    if (rst_n && resv_rsp_valid) begin
      resv_rsp_seen    <= 1'b1;
      resv_rsp_ok_seen <= resv_rsp_ok;
    end
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
      if (rst_n && cnt_quota_refusal[tenant]) begin
        refusals_seen[tenant]++;
      end
    end
    rst_q <= rst_n;
    if (!rst_n && !rst_q && (alloc_ready || free_ready || resv_ready || mem_rd_valid || mem_wr_valid ||
                   mem_wdata_valid)) begin
      fail("a port is active during reset");
    end
  end

  // Stimulus
  task automatic do_init();
    @(negedge clk);
    init_start = 1'b1;
    @(negedge clk);
    init_start = 1'b0;
    while (!init_done) @(negedge clk);
    model_init();
  endtask

  task automatic raw_alloc(input int tenant, input int cclass, output alloc_rsp_t rsp);
    @(negedge clk);
    alloc_valid      = 1'b1;
    alloc_req.job    = (forced_job >= 0) ? JOB_W'(forced_job) : JOB_W'($urandom_range(1));
    alloc_req.tenant = TENANT_W'(tenant);
    alloc_req.cclass = chunk_class_e'(cclass);
    current_class    = cclass;
    @(posedge clk);
    while (!alloc_ready) @(posedge clk);
    #0.1;
    alloc_valid = 1'b0;
    while (rsp_queue.size() == 0) @(negedge clk);
    rsp = rsp_queue.pop_front();
  endtask

  task automatic do_alloc(input int tenant, input int cclass, output bit ok,
                          output logic [CHUNK_PTR_W-1:0] ptr);
    alloc_rsp_t rsp;
    raw_alloc(tenant, cclass, rsp);
    check_alloc(tenant, cclass, rsp, ok, ptr);
  endtask

  // A response against the model, and the chunk taken over by its owner
  task automatic check_alloc(input int tenant, input int cclass, input alloc_rsp_t rsp,
                             output bit ok, output logic [CHUNK_PTR_W-1:0] ptr);
    logic [CHUNK_PTR_W-1:0] expected_ptr;
    bit expected_ok;
    bit expected_err;
    chunk_t chunk;
    expected_err = model_fenced;
    if (rsp.job != alloc_req.job) begin
      fail($sformatf("response job %0d, request job %0d", rsp.job, alloc_req.job));
    end
    expected_ok = model_alloc(tenant, cclass, int'(alloc_req.job), expected_ptr);
    ok = rsp.ok;
    ptr = rsp.ptr;
    if (rsp.ok != expected_ok || (expected_ok && rsp.ptr != expected_ptr)) begin
      fail($sformatf(
           "alloc t%0d c%0d: got ok=%0d ptr=%h, model ok=%0d ptr=%h",
           tenant,
           cclass,
           rsp.ok,
           rsp.ptr,
           expected_ok,
           expected_ptr
           ));
    end
    if (rsp.err != expected_err) begin
      fail($sformatf("alloc t%0d c%0d: err %0d, fenced %0d", tenant, cclass, rsp.err, model_fenced));
    end
    if (rsp.ok) begin
      allocs_ok++;
      chunk.ptr = rsp.ptr;
      chunk.tenant = tenant;
      chunk.cclass = cclass;
      take_chunk(chunk);
    end else begin
      allocs_refused++;
    end
  endtask

  task automatic do_free(input int index, input bit merge = 1'b1,
                         input logic [CHUNK_PTR_W-1:0] stop_at = '0);
    chunk_t chunk;
    chunk = owned[index];
    issue_free(index);
    model_free(chunk, merge, stop_at);
    frees_done++;
  endtask

  // The free on the port, with the chunk taken from its owner
  task automatic issue_free(input int index);
    chunk_t chunk;
    chunk = owned[index];
    owned.delete(index);
    for (int unit = 0; unit < (1 << chunk.cclass); unit++) begin
      unit_owner.delete(chunk.ptr + CHUNK_PTR_W'(unit));
    end
    @(negedge clk);
    free_valid      = 1'b1;
    free_req.tenant = TENANT_W'(chunk.tenant);
    free_req.cclass = chunk_class_e'(chunk.cclass);
    free_req.ptr    = chunk.ptr;
    @(posedge clk);
    while (!free_ready) @(posedge clk);
    #0.1;
    free_valid = 1'b0;
  endtask

  task automatic wait_idle();
    @(negedge clk);
    while (!idle) @(negedge clk);
  endtask

  task automatic check_counters(input string where);
    wait_idle();
    // The watermark compares are two registers behind
    repeat (3) @(negedge clk);
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
      if (longint'(chunk_bytes[tenant]) != model_usage[tenant]) begin
        fail($sformatf(
             "%s: chunk bytes of tenant %0d are %0d, model %0d",
             where,
             tenant,
             chunk_bytes[tenant],
             model_usage[tenant]
             ));
      end
      if (longint'(usage[tenant]) != model_charge(tenant)) begin
        fail($sformatf(
             "%s: charge of tenant %0d is %0d, model %0d",
             where,
             tenant,
             usage[tenant],
             model_charge(
                 tenant
             )
             ));
      end
      if (usage_over[tenant] != (usage_wmark[tenant] != 0 && model_charge(
              tenant
          ) > longint'(usage_wmark[tenant]))) begin
        fail($sformatf(
             "%s: usage watermark flag of tenant %0d is %0d", where, tenant, usage_over[tenant]));
      end
    end
    if (low_space != (model_free_frame_bytes() < longint'(free_wmark))) begin
      fail($sformatf(
           "%s: low space flag %0d with %0d free frame bytes, watermark %0d",
           where,
           low_space,
           model_free_frame_bytes(),
           free_wmark
           ));
    end
    if (merged_buddy.num() != 0) begin
      fail($sformatf(
           "%s: %0d buddies the model merged were never unlinked", where, merged_buddy.num()));
      merged_buddy.delete();
    end
    if (longint'(free_bytes) != model_free_bytes) begin
      fail($sformatf("%s: free bytes %0d, model %0d", where, free_bytes, model_free_bytes));
    end
    if (fenced != model_fenced) begin
      fail($sformatf("%s: fence %0d, model %0d", where, fenced, model_fenced));
    end
  endtask

  // First buddy on the merge path of a free whose header the allocator did not read, or 0
  function automatic logic [CHUNK_PTR_W-1:0] first_unread_buddy(input chunk_t chunk);
    logic [CHUNK_PTR_W-1:0] ptr;
    logic [CHUNK_PTR_W-1:0] buddy;
    int list;
    bit found;
    ptr = chunk.ptr;
    for (int cclass = chunk.cclass; cclass < 6; cclass++) begin
      buddy = ptr ^ (CHUNK_PTR_W'(1) << cclass);
      if (unmarked.exists(buddy)) return '0;
      list  = list_of(chunk.tenant, cclass);
      found = 1'b0;
      foreach (model_list[list][index]) begin
        if (model_list[list][index] == buddy) found = 1'b1;
      end
      if (!found) return '0;
      if (!beats_read.exists(buddy)) return buddy;
      ptr = ptr & ~(CHUNK_PTR_W'(1) << cclass);
    end
    return '0;
  endfunction

  function automatic int random_class();
    int draw;
    draw = $urandom_range(99);
    if (draw < 30) return 0;
    if (draw < 45) return 1;
    if (draw < 60) return 2;
    if (draw < 70) return 3;
    if (draw < 80) return 4;
    if (draw < 90) return 5;
    return 6;
  endfunction

  task automatic random_ops(input int count, input int free_percent);
    bit ok;
    logic [CHUNK_PTR_W-1:0] ptr;
    for (int op = 0; op < count; op++) begin
      if (owned.size() != 0 && $urandom_range(99) < free_percent) begin
        do_free($urandom_range(owned.size() - 1));
      end else begin
        do_alloc($urandom_range(NUM_TENANTS - 1), random_class(), ok, ptr);
      end
      repeat ($urandom_range(3)) @(negedge clk);
    end
  endtask

  // DRAM image against the model, after a flush
  task automatic check_image(input string where);
    logic [DATA_W-1:0] beat;
    logic [127:0] header;
    logic [127:0] record;
    logic [126:0] expected_bits[int];
    logic [CHUNK_PTR_W-1:0] ptr;
    logic [CHUNK_PTR_W-1:0] prev;
    beat = u_dram.peek({CTRL_BASE, 6'd0});
    if (beat[31:0] != (model_fenced ? 32'd0 : 32'h4143_4D49)) begin
      fail($sformatf("%s: magic %h with fence %0d", where, beat[31:0], model_fenced));
    end
    if (beat[63:32] != 32'(model_frontier))
      fail($sformatf("%s: frontier %0d, model %0d", where, beat[63:32], model_frontier));
    if (beat[127:64] != 64'(model_free_bytes))
      fail($sformatf("%s: image free bytes %0d", where, beat[127:64]));
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
      if (beat[128+64*tenant+:64] != 64'(model_usage[tenant])) begin
        fail($sformatf(
             "%s: image usage of tenant %0d is %0d", where, tenant, beat[128+64*tenant+:64]));
      end
    end
    beat = u_dram.peek({CTRL_BASE, 6'd0} + CHUNK_PTR_W'(4));
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
      if (beat[64+64*tenant+:64] != 64'(model_charge(tenant))) begin
        fail($sformatf(
             "%s: image charge of tenant %0d is %0d", where, tenant, beat[64+64*tenant+:64]));
      end
    end
    if (beat[511:320] != 0) fail($sformatf("%s: control block beat 4 tail is not zero", where));
    for (int list = 0; list < NUM_LISTS; list++) begin
      logic [63:0] entry;
      int cclass;
      int owner;
      beat   = u_dram.peek({CTRL_BASE, 6'd0} + CHUNK_PTR_W'(1 + list / 8));
      entry  = beat[64*(list%8)+:64];
      cclass = (list == SHARED_LIST) ? 6 : list % 6;
      owner  = (list == SHARED_LIST) ? 255 : list / 6;
      if (entry[63:32] != 32'(model_list[list].size())) begin
        fail($sformatf(
             "%s: list %0d count %0d, model %0d", where, list, entry[63:32], model_list[list].size()
             ));
        continue;
      end
      // Under the fence a header may hold a write that never landed, so only counts are checked
      if (model_fenced) continue;
      if (model_list[list].size() == 0) begin
        if (entry[31:0] != 0)
          fail($sformatf("%s: empty list %0d has head %h", where, list, entry[31:0]));
        continue;
      end
      ptr  = entry[CHUNK_PTR_W-1:0];
      prev = '0;
      for (int position = 0; position < model_list[list].size(); position++) begin
        int frame;
        int node;
        if (ptr != model_list[list][position]) begin
          fail($sformatf(
               "%s: list %0d position %0d holds %h, model %h",
               where,
               list,
               position,
               ptr,
               model_list[list][position]
               ));
          break;
        end
        beat   = u_dram.peek(ptr);
        header = beat[127:0];
        if (header[63:32] != 32'(prev) || header[71:64] != 8'(cclass) ||
            header[79:72] != 8'(owner) || header[127:80] != 0) begin
          fail($sformatf("%s: header of %h on list %0d is %h", where, ptr, list, header));
        end
        frame = int'(ptr >> 6) - int'(DATA_BASE);
        node  = (1 << (6 - cclass)) - 1 + int'(ptr[5:0] >> cclass);
        if (!expected_bits.exists(frame)) expected_bits[frame] = '0;
        if (!unmarked.exists(ptr)) expected_bits[frame][node] = 1'b1;
        prev = ptr;
        ptr = header[CHUNK_PTR_W-1:0];
      end
      if (ptr != '0)
        fail($sformatf(
             "%s: list %0d does not end after %0d chunks", where, list, model_list[list].size()));
    end
    for (int frame = 0; frame < (model_fenced ? 0 : model_frontier); frame++) begin
      logic [126:0] bits;
      bits   = expected_bits.exists(frame) ? expected_bits[frame] : '0;
      beat   = u_dram.peek({REC_BASE, 6'd0} + CHUNK_PTR_W'(frame / 4));
      record = beat[128*(frame%4)+:128];
      if (record != {1'b1, bits}) begin
        fail($sformatf("%s: record of frame %0d is %h, model %h", where, frame, record, {1'b1, bits}
             ));
      end
    end
  endtask

  task automatic do_flush();
    @(negedge clk);
    flush_start = 1'b1;
    @(negedge clk);
    flush_start = 1'b0;
    while (!flush_done) @(negedge clk);
    if (u_dram.pending_count() != 0) fail("flush done with writes outstanding");
  endtask

  task automatic do_restore(output bit failed);
    @(negedge clk);
    restore_start = 1'b1;
    @(negedge clk);
    restore_start = 1'b0;
    while (!restore_done) @(negedge clk);
    failed = restore_err;
  endtask

  task automatic do_reset(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // The model applies a free when it is taken, the allocator when it ends, so a reservation is
  // only compared with the model once every operation has ended
  task automatic do_reserve(input int job, input int tenant, input longint grow, output bit ok);
    wait_idle();
    resv_valid          = 1'b1;
    resv_req.job        = JOB_W'(job);
    resv_req.tenant     = TENANT_W'(tenant);
    resv_req.alloc_bytes = USAGE_W'(grow);
    resv_rsp_seen       = 1'b0;
    @(posedge clk);
    while (!resv_ready) @(posedge clk);
    #0.1;
    resv_valid = 1'b0;
    while (!resv_rsp_seen) @(negedge clk);
    ok = resv_rsp_ok_seen;
    resv_checked++;
    if (ok != model_reserve(job, tenant, grow)) begin
      fail($sformatf(
           "reservation job %0d tenant %0d grow %0d: got ok=%0d, model %0d (charge %0d, model %0d, quota %0d, other job live %0d with %0d)",
           job,
           tenant,
           grow,
           ok,
           !ok,
           usage[tenant],
           model_charge(
               tenant
           ),
           quota[tenant],
           model_resv_live[1-job],
           model_resv_bytes[1-job]
           ));
      model_resv_live[job] = ok;
    end
  endtask

  task automatic end_reservation(input int job);
    @(negedge clk);
    resv_end_valid = 1'b1;
    resv_end_job   = JOB_W'(job);
    @(negedge clk);
    resv_end_valid = 1'b0;
    model_resv_live[job] = 1'b0;
  endtask

  // Tests
  task automatic test_random(input int count);
    random_ops(count, 45);
    check_counters("random");
  endtask

  // A class empty while a larger one of the tenant is free splits that one, not a new frame
  task automatic test_empty_class();
    bit ok;
    logic [CHUNK_PTR_W-1:0] whole;
    logic [CHUNK_PTR_W-1:0] piece;
    int frontier_before;
    do_init();
    do_alloc(2, 5, ok, whole);
    // The upper half stays held, so the freed 2 KB chunk cannot merge
    do_alloc(2, 5, ok, piece);
    do_free(owned.size() - 2);
    frontier_before = model_frontier;
    do_alloc(2, 0, ok, piece);
    if (!ok || (piece >> 5) != (whole >> 5) || model_frontier != frontier_before) begin
      fail($sformatf("64 B alloc took %h, not a split of the free 2 KB chunk %h", piece, whole));
    end
    do_alloc(2, 0, ok, piece);
    do_alloc(2, 3, ok, piece);
    check_counters("empty class");
  endtask

  // A frame carved for one tenant never serves another, so tenant 1 carves a fresh one
  task automatic test_tenant_frames();
    bit ok;
    logic [CHUNK_PTR_W-1:0] first;
    logic [CHUNK_PTR_W-1:0] other;
    do_init();
    do_alloc(0, 0, ok, first);
    do_alloc(1, 0, ok, other);
    if ((first >> 6) == (other >> 6)) fail("two tenants share a carved frame");
    do_alloc(0, 6, ok, first);
    do_free(owned.size() - 1);
    do_alloc(3, 2, ok, other);
    if ((other >> 6) != (first >> 6)) fail("a free 4 KB chunk on the shared list was not reused");
    check_counters("tenant frames");
  endtask

  // Pops right after pushes find the next nodes on chip and read only the frame records
  task automatic test_cached_heads();
    bit ok;
    logic [CHUNK_PTR_W-1:0] ptr;
    int reads_before;
    do_init();
    repeat (4) do_alloc(0, 6, ok, ptr);
    repeat (4) do_free(owned.size() - 1);
    wait_idle();
    reads_before = u_dram.reads_seen;
    repeat (4) do_alloc(1, 6, ok, ptr);
    if (u_dram.reads_seen - reads_before != 4) begin
      fail($sformatf(
           "four pops after four pushes made %0d reads, not 4", u_dram.reads_seen - reads_before));
    end
    check_counters("cached heads");
  endtask

  // Offered together, the free is taken first and its chunk is the next one out
  task automatic test_free_with_alloc();
    bit ok;
    logic [CHUNK_PTR_W-1:0] ptr;
    logic [CHUNK_PTR_W-1:0] freed;
    do_alloc(3, 1, ok, ptr);
    do_alloc(3, 1, ok, freed);
    wait_idle();
    fork
      do_free(owned.size() - 1);
      do_alloc(3, 1, ok, ptr);
    join
    if (ptr != freed)
      fail($sformatf("alloc offered with a free got %h, not the freed %h", ptr, freed));
    check_counters("free with alloc");
  endtask

  // Fill a small area until it is full
  task automatic test_no_space();
    bit ok;
    alloc_rsp_t rsp;
    logic [CHUNK_PTR_W-1:0] ptr;
    data_limit = DATA_BASE + 3;
    do_init();
    do_alloc(0, 6, ok, ptr);
    do_alloc(1, 5, ok, ptr);
    do_alloc(2, 0, ok, ptr);
    do_alloc(3, 0, ok, ptr);
    if (ok) fail("alloc succeeded with the area full");
    do_alloc(1, 4, ok, ptr);
    if (!ok) fail("1 KB alloc failed with half a frame of tenant 1 free");
    do_alloc(1, 5, ok, ptr);
    if (ok) fail("2 KB alloc succeeded with no 2 KB free");
    raw_alloc(1, 7, rsp);
    if (rsp.ok) fail("alloc of class 7 answered ok");
    if (rsp.err) fail("alloc of class 7 answered err = 1");
    check_counters("no space");
    data_limit = DATA_BASE + 24;
  endtask

  task automatic test_flush_restore();
    bit failed;
    random_ops(20, 50);
    // A free just before the flush leaves its writes in flight
    if (owned.size() != 0) do_free(owned.size() - 1);
    do_flush();
    check_image("flush");
    do_reset(4);
    do_restore(failed);
    if (failed) fail("restore reported an error after a good flush");
    check_counters("restore");
    random_ops(300, 45);
    check_counters("after restore");
    do_flush();
    check_image("second flush");
  endtask

  task automatic test_bad_magic();
    bit failed;
    logic [DATA_W-1:0] beat;
    beat = u_dram.peek({CTRL_BASE, 6'd0});
    u_dram.poke({CTRL_BASE, 6'd0}, beat ^ 1);
    do_restore(failed);
    if (!failed) fail("restore accepted a wrong magic word");
    check_counters("bad magic");
    u_dram.poke({CTRL_BASE, 6'd0}, beat);
  endtask

  task automatic test_quota();
    bit ok;
    logic [CHUNK_PTR_W-1:0] ptr;
    int refusals_before;
    do_init();
    quota[1] = 16384;
    do_alloc(1, 5, ok, ptr);
    do_reserve(0, 1, 8192, ok);
    if (!ok) fail("reservation within the quota refused");
    refusals_before = refusals_seen[1];
    // One frame is charged, so 4,096 bytes of growth fit exactly and one byte more needs a frame
    do_reserve(1, 1, 4097, ok);
    if (ok) fail("reservation past the quota granted");
    repeat (2) @(negedge clk);
    if (refusals_seen[1] != refusals_before + 1) fail("no refusal pulse");
    do_reserve(1, 1, 4096, ok);
    if (!ok) fail("reservation that fits exactly refused");
    end_reservation(1);
    do_reserve(1, 2, 1 << 30, ok);
    if (!ok) fail("reservation of a tenant without quota refused");
    end_reservation(1);
    do_alloc(1, 5, ok, ptr);
    end_reservation(0);
    // The second 2 KB chunk came from the carved frame, so the charge is still one frame
    do_reserve(0, 1, 12289, ok);
    if (ok) fail("reservation past the quota after allocations granted");
    do_reserve(0, 1, 12288, ok);
    if (!ok) fail("reservation up to the quota after allocations refused");
    end_reservation(0);
    quota[1] = 0;
    check_counters("quota");
  endtask

  // A reservation end that lands while a check is in flight is seen by that check
  task automatic test_quota_restart();
    bit ok;
    logic [CHUNK_PTR_W-1:0] ptr;
    for (int lag = 0; lag < 2; lag++) begin
      do_init();
      quota[1] = 16384;
      repeat (2) do_alloc(1, 5, ok, ptr);
      do_reserve(1, 1, 8192, ok);
      if (!ok) fail("reservation within the quota refused");
      fork
        do_reserve(0, 1, 8192, ok);
        begin
          @(posedge clk iff (resv_valid && resv_ready));
          repeat (lag) @(posedge clk);
          @(negedge clk);
          resv_end_valid = 1'b1;
          resv_end_job = 1'b1;
          model_resv_live[1] = 1'b0;
          @(negedge clk);
          resv_end_valid = 1'b0;
        end
      join
      if (!ok) fail($sformatf("reservation refused although job 1 ended %0d cycles into it", lag));
      end_reservation(0);
      quota[1] = 0;
    end
    check_counters("quota restart");
  endtask

  // A frame taken for a job comes out of its reservation, which makes room for another job
  // of the same tenant
  task automatic test_quota_frame_charge();
    bit ok;
    logic [CHUNK_PTR_W-1:0] ptr;
    do_init();
    quota[1] = 32768;
    do_reserve(0, 1, 12288, ok);
    if (!ok) fail("three-frame reservation within the quota refused");
    forced_job = 0;
    do_alloc(1, 6, ok, ptr);
    forced_job = -1;
    if (!ok) fail("frame for a job with a reservation refused");

    // One frame charged and two still reserved leave exactly 20,480 bytes
    do_reserve(1, 1, 20481, ok);
    if (ok) fail("reservation past the quota beside a charged job granted");
    do_reserve(1, 1, 20480, ok);
    if (!ok) fail("reservation up to the quota beside a charged job refused");
    end_reservation(1);
    end_reservation(0);
    quota[1] = 0;
    check_counters("quota frame charge");
  endtask

  task automatic test_meta_error();
    bit ok;
    bit failed;
    logic [CHUNK_PTR_W-1:0] ptr;
    alloc_rsp_t rsp;
    int errors_before;
    // A write error of an allocation still hands out its chunk, then fences
    do_init();
    do_alloc(0, 1, ok, ptr);
    wait_idle();
    errors_before = meta_errs_seen;
    u_dram.fail_next_b = 1'b1;
    do_alloc(0, 1, ok, ptr);
    if (!ok) fail("alloc answered ok = 0 for its own write error");
    model_fenced = 1'b1;
    check_counters("write error");
    if (meta_errs_seen == errors_before) fail("write error not reported");
    do_init();

    // A read error fails the allocation and leaves everything as it was
    do_alloc(3, 0, ok, ptr);
    do_alloc(3, 0, ok, ptr);
    wait_idle();
    errors_before = meta_errs_seen;
    u_dram.fail_next_read = 1'b1;
    raw_alloc(3, 0, rsp);
    if (rsp.ok) fail("alloc answered ok after a read error");
    if (!rsp.err) fail("alloc answered err = 0 after a read error");
    check_counters("read error");
    if (meta_errs_seen == errors_before) fail("read error not reported");
    do_alloc(3, 0, ok, ptr);
    check_counters("after a read error");

    // A failed header read of a restored list leaves the list as it was
    do_init();
    repeat (3) do_alloc(0, 6, ok, ptr);
    repeat (3) do_free(owned.size() - 1);
    do_flush();
    do_reset(3);
    do_restore(failed);
    if (failed) fail("restore failed");
    errors_before = meta_errs_seen;
    u_dram.fail_next_read = 1'b1;
    raw_alloc(2, 6, rsp);
    if (rsp.ok) fail("alloc answered ok after a header read error");
    if (!rsp.err) fail("alloc answered err = 0 after a header read error");
    do_alloc(2, 6, ok, ptr);
    do_alloc(2, 6, ok, ptr);
    check_counters("header read error");
    wait_idle();
    if (meta_errs_seen == errors_before) fail("read error not reported");

    // A failed record read on a free pushes the chunk unmerged
    do_init();
    do_alloc(1, 0, ok, ptr);
    wait_idle();
    errors_before = meta_errs_seen;
    u_dram.fail_next_read = 1'b1;
    do_free(owned.size() - 1, 1'b0);
    check_counters("record read error on a free");
    if (meta_errs_seen == errors_before) fail("record read error on a free not reported");

    // A failed buddy header read stops the merge, and lists and records stay consistent
    do_init();
    do_alloc(2, 0, ok, ptr);
    do_alloc(2, 0, ok, ptr);
    do_free(owned.size() - 2);
    wait_idle();
    errors_before = meta_errs_seen;
    fork
      do_free(owned.size() - 1, 1'b1, owned[owned.size()-1].ptr ^ CHUNK_PTR_W'(1));
      begin
        @(posedge clk iff (mem_rdata_valid && rst_n));
        u_dram.fail_next_read = 1'b1;
      end
    join
    check_counters("buddy read error");
    if (meta_errs_seen == errors_before) fail("buddy header read error not reported");
    do_flush();
    check_image("buddy read error");
    do_init();
  endtask

  // Every 64 B unit of every carved frame lies in exactly one chunk, owned or on a list
  function automatic void check_ownership(input string where);
    int units_in[logic [CHUNK_PTR_W-1:0]];
    logic [CHUNK_PTR_W-1:0] unit;
    foreach (owned[index]) begin
      for (int offset = 0; offset < (1 << owned[index].cclass); offset++) begin
        unit = owned[index].ptr + CHUNK_PTR_W'(offset);
        units_in[unit] = units_in.exists(unit) ? units_in[unit] + 1 : 1;
      end
    end
    for (int list = 0; list < NUM_LISTS; list++) begin
      foreach (model_list[list][position]) begin
        for (int offset = 0; offset < (1 << ((list == SHARED_LIST) ? 6 : list % 6)); offset++) begin
          unit = model_list[list][position] + CHUNK_PTR_W'(offset);
          units_in[unit] = units_in.exists(unit) ? units_in[unit] + 1 : 1;
        end
      end
    end
    for (int frame = 0; frame < model_frontier; frame++) begin
      for (int offset = 0; offset < 64; offset++) begin
        unit = (CHUNK_PTR_W'(DATA_BASE) + CHUNK_PTR_W'(frame)) * 64 + CHUNK_PTR_W'(offset);
        if (!units_in.exists(unit) || units_in[unit] != 1) begin
          fail($sformatf(
               "%s: 64 B unit %h lies in %0d chunks", where, unit, units_in.exists(unit) ? units_in[unit] : 0));
          return;
        end
      end
    end
    if (units_in.num() != model_frontier * 64) begin
      fail($sformatf("%s: %0d units in chunks, %0d carved", where, units_in.num(), model_frontier * 64));
    end
  endfunction

  typedef enum int {
    ERROR_ALLOC,
    ERROR_SPLIT,
    ERROR_FREE,
    ERROR_MERGE
  } error_op_e;

  function automatic int owned_index(input int tenant, input logic [CHUNK_PTR_W-1:0] ptr);
    foreach (owned[index]) begin
      if (owned[index].tenant == tenant && owned[index].ptr == ptr) return index;
    end
    return -1;
  endfunction

  task automatic free_at(input int tenant, input logic [CHUNK_PTR_W-1:0] ptr);
    int index;
    index = owned_index(tenant, ptr);
    if (index < 0) fail($sformatf("error set-up: tenant %0d owns no chunk at %h", tenant, ptr));
    else do_free(index);
  endtask

  // The state each operation under test starts from, in one frame carved by the set-up
  task automatic error_setup(input error_op_e op, output logic [CHUNK_PTR_W-1:0] frame);
    bit ok;
    logic [CHUNK_PTR_W-1:0] ptr;
    int merge_order[$];
    do_init();
    case (op)
      // Tenant 1 holds 64 B units 0 to 15 but 0, 2, 4, 6 and 8, which are on its list in the
      // order 8, 6, 4, 2, 0 with no cached next node
      ERROR_ALLOC, ERROR_FREE: begin
        for (int unit = 0; unit < 16; unit++) begin
          do_alloc(1, 0, ok, ptr);
          if (unit == 0) frame = ptr;
        end
        for (int unit = 0; unit < 16; unit += 2) free_at(1, frame + CHUNK_PTR_W'(unit));
        repeat (3) do_alloc(1, 0, ok, ptr);
      end
      // Tenant 2 fills a frame with 256 B chunks and its 256 B list ends as 32, 24, 16, 8, 0 (in
      // 64 B units) with no cached next node, and nothing smaller is free
      ERROR_SPLIT: begin
        for (int chunk = 0; chunk < 16; chunk++) begin
          do_alloc(2, 2, ok, ptr);
          if (chunk == 0) frame = ptr;
        end
        for (int chunk = 0; chunk < 16; chunk += 2) free_at(2, frame + CHUNK_PTR_W'(4 * chunk));
        repeat (3) do_alloc(2, 2, ok, ptr);
      end
      // Tenant 3 has 64 B units 8, 0, 4 on one list, 128 B chunks 10, 2, 6 on the next, and
      // 256 B chunk 12 on the third, so freeing unit 1 unlinks 0 and 2 from the middle of their
      // lists and pushes 256 B at 0 in front of 12
      ERROR_MERGE: begin
        for (int unit = 0; unit < 16; unit++) begin
          do_alloc(3, 0, ok, ptr);
          if (unit == 0) frame = ptr;
        end
        merge_order = '{6, 7, 2, 3, 10, 11, 12, 13, 14, 15, 4, 0, 8};
        foreach (merge_order[index]) free_at(3, frame + CHUNK_PTR_W'(merge_order[index]));
      end
      default: ;
    endcase
    wait_idle();
  endtask

  // An error on each DRAM access of an allocation, a split, a free and a merge in turn. After
  // each, free bytes, chunk bytes, charges, the ownership of every unit and the DRAM image must
  // match the model, and the allocator must go on serving random traffic.
  task automatic test_error_injection();
    bit ok;
    bit failed;
    logic [CHUNK_PTR_W-1:0] frame;
    logic [CHUNK_PTR_W-1:0] ptr;
    logic [CHUNK_PTR_W-1:0] target;
    alloc_rsp_t rsp;
    chunk_t chunk;
    int index;
    int errors_before;
    int tenant;
    int accesses;
    string where;
    string names[4] = '{"allocation", "split", "free", "merge"};
    int expected_accesses[4] = '{4, 6, 4, 10};
    for (int op = ERROR_ALLOC; op <= ERROR_MERGE; op++) begin
      for (int access = 1; access <= 16; access++) begin
        where = $sformatf("error on access %0d of a %s", access, names[op]);
        error_setup(error_op_e'(op), frame);
        errors_before = meta_errs_seen;
        u_dram.failed_read = 1'b0;
        u_dram.failed_write = 1'b0;
        u_dram.access_count = 0;
        u_dram.fail_access_at = access;
        u_dram.lose_failed_write = access[0];
        beats_read.delete();
        if (op == ERROR_ALLOC || op == ERROR_SPLIT) begin
          tenant = (op == ERROR_ALLOC) ? 1 : 2;
          raw_alloc(tenant, 0, rsp);
          wait_idle();
          accesses = u_dram.access_count;
          if (u_dram.failed_read) begin
            if (rsp.ok) fail($sformatf("%s: answered ok", where));
            if (!rsp.err) fail($sformatf("%s: answered err = 0", where));
          end else begin
            // Every read came before the first write, so a write error still hands out the chunk
            check_alloc(tenant, 0, rsp, ok, ptr);
            if (u_dram.failed_write && !ok) fail($sformatf("%s: allocation refused", where));
          end
        end else begin
          tenant = (op == ERROR_FREE) ? 1 : 3;
          target = frame + CHUNK_PTR_W'((op == ERROR_FREE) ? 15 : 1);
          index = owned_index(tenant, target);
          chunk = owned[index];
          issue_free(index);
          wait_idle();
          accesses = u_dram.access_count;
          if (u_dram.failed_read && u_dram.failed_beat == record_beat(target)) begin
            model_free(chunk, 1'b0);
          end else if (u_dram.failed_read) begin
            model_free(chunk, 1'b1, u_dram.failed_beat);
          end else if (u_dram.failed_write) begin
            // The fence stops the merge at the first buddy not yet read
            model_free(chunk, 1'b1, first_unread_buddy(chunk));
          end else begin
            model_free(chunk);
          end
          // The model took the free after its header reads, so it waits for none of them
          merged_buddy.delete();
          frees_done++;
        end
        u_dram.fail_access_at = 0;
        if (u_dram.failed_write) model_fenced = 1'b1;
        check_counters(where);
        if ((u_dram.failed_read || u_dram.failed_write) && meta_errs_seen == errors_before) begin
          fail($sformatf("%s: no metadata error reported", where));
        end
        check_ownership(where);
        do_flush();
        check_image(where);
        random_ops(40, 45);
        check_counters({where, ", then random traffic"});
        check_ownership({where, ", then random traffic"});
        if (!(u_dram.failed_read || u_dram.failed_write)) begin
          if (accesses != expected_accesses[op]) begin
            fail($sformatf(
                 "a %s made %0d DRAM accesses, not %0d",
                 names[op],
                 accesses,
                 expected_accesses[op]
                 ));
          end
          $display("tb_alloc: error injected on each of the %0d accesses of the %s", access - 1,
                   names[op]);
          break;
        end
      end
    end
  endtask

  // The fence: refused allocations, unmerged frees, a flush without magic, a refused restore,
  // and init as the way out. Then an error on each control block write of a flush.
  task automatic test_fence();
    bit ok;
    bit failed;
    logic [CHUNK_PTR_W-1:0] ptr;
    logic [DATA_W-1:0] beat;
    int reads_before;
    int writes_before;
    int errors_before;
    int index;
    string where;
    do_init();
    repeat (8) do_alloc(1, 0, ok, ptr);
    repeat (4) do_alloc(2, 3, ok, ptr);
    do_alloc(0, 6, ok, ptr);
    wait_idle();
    if (fenced) fail("fenced before any write error");

    // The failing write is the allocation's own, so it still gets its chunk
    errors_before = meta_errs_seen;
    u_dram.lose_failed_write = 1'b1;
    u_dram.fail_next_b = 1'b1;
    do_alloc(3, 1, ok, ptr);
    if (!ok) fail("fence: allocation refused for its own write error");
    wait_idle();
    model_fenced = 1'b1;
    check_counters("fence raised");
    if (meta_errs_seen == errors_before) fail("fence: write error not reported");

    // Refused allocations touch nothing
    reads_before  = u_dram.reads_seen;
    writes_before = u_dram.writes_seen;
    for (int cclass = 0; cclass <= 6; cclass++) do_alloc(cclass % NUM_TENANTS, cclass, ok, ptr);
    wait_idle();
    if (u_dram.reads_seen != reads_before || u_dram.writes_seen != writes_before) begin
      fail("fence: a refused allocation accessed DRAM");
    end
    check_counters("fenced allocations");

    // Frees read and write nothing and push unmerged, the 4 KB one onto the shared list
    reads_before  = u_dram.reads_seen;
    writes_before = u_dram.writes_seen;
    for (index = owned.size() - 1; index >= 0; index--) begin
      if (owned[index].tenant != 3) do_free(index);
    end
    wait_idle();
    if (u_dram.reads_seen != reads_before) fail("fence: a free read DRAM");
    if (u_dram.writes_seen != writes_before) fail("fence: a free wrote DRAM");
    check_counters("fenced frees");
    check_ownership("fenced frees");

    // No image to restore
    do_flush();
    check_image("fenced flush");
    reads_before = u_dram.reads_seen;
    do_restore(failed);
    if (!failed) fail("fence: restore accepted");
    if (u_dram.reads_seen != reads_before) fail("fence: refused restore read DRAM");
    check_counters("refused restore");

    // A further error, on a fenced flush, keeps the fence and is reported
    errors_before = meta_errs_seen;
    do_free(owned.size() - 1);
    u_dram.fail_next_b = 1'b1;
    do_flush();
    check_counters("error while fenced");
    check_ownership("error while fenced");
    if (meta_errs_seen == errors_before) fail("fence: error while fenced not reported");

    // Init lifts the fence
    do_init();
    u_dram.lose_failed_write = 1'b0;
    if (fenced) fail("fence: still fenced after init");
    random_ops(100, 40);
    check_counters("after fence");
    check_ownership("after fence");
    do_flush();
    check_image("after fence");

    // An error on any control block write leaves no image that restores. A lost beat 0 stops
    // the flush and leaves the previous image whole, and any later error leaves magic 0.
    for (int trial = 0; trial < 7; trial++) begin
      int access;
      bit lose;
      logic [DATA_W-1:0] image[5];
      access = (trial < 6) ? trial + 1 : 1;
      lose   = (trial < 6);
      do_init();
      random_ops(30, 40);
      wait_idle();
      for (int index = 0; index < 5; index++) image[index] = u_dram.peek({CTRL_BASE, 6'd0} + CHUNK_PTR_W'(index));
      u_dram.lose_failed_write = lose;
      u_dram.failed_write = 1'b0;
      u_dram.access_count = 0;
      u_dram.fail_access_at = access;
      do_flush();
      u_dram.fail_access_at = 0;
      u_dram.lose_failed_write = 1'b0;
      where = $sformatf("control block error on write %0d, lost %0d", access, lose);
      if (!u_dram.failed_write) fail($sformatf("%s: not injected", where));
      if (u_dram.access_count != ((access == 1) ? 1 : (access < 6) ? 5 : 6)) begin
        fail($sformatf("%s: flush made %0d writes", where, u_dram.access_count));
      end
      beat = u_dram.peek({CTRL_BASE, 6'd0});
      if (access == 1 && lose) begin
        for (int index = 0; index < 5; index++) begin
          if (u_dram.peek({CTRL_BASE, 6'd0} + CHUNK_PTR_W'(index)) != image[index])
            fail($sformatf("%s: beat %0d of the previous image changed", where, index));
        end
      end else if (beat[31:0] != 0) begin
        fail($sformatf("%s: magic %h", where, beat[31:0]));
      end
      model_fenced = 1'b1;
      check_counters(where);
      do_restore(failed);
      if (!failed) fail($sformatf("%s: restore accepted", where));
    end

    // Reset clears the fence as well
    do_reset(3);
    model_init();
    repeat (2) @(negedge clk);
    if (fenced) fail("fence: still fenced after reset");
    do_init();
  endtask

  // Chunk bytes, charges and free bytes in the first idle cycle, with no settling time
  task automatic check_figures_at_idle(input string where);
    wait_idle();
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
      if (longint'(chunk_bytes[tenant]) != model_usage[tenant]) begin
        fail($sformatf("%s: idle with chunk bytes of tenant %0d at %0d, model %0d", where, tenant,
                       chunk_bytes[tenant], model_usage[tenant]));
      end
      if (longint'(usage[tenant]) != model_charge(tenant)) begin
        fail($sformatf("%s: idle with charge of tenant %0d at %0d, model %0d", where, tenant,
                       usage[tenant], model_charge(tenant)));
      end
    end
    if (longint'(free_bytes) != model_free_bytes) begin
      fail($sformatf("%s: idle with free bytes %0d, model %0d", where, free_bytes,
                     model_free_bytes));
    end
  endtask

  // A fenced free writes nothing, so no table entry covers its last cycle. Idle must still wait
  // until its figures have landed, for split chunks and for a 4 KB chunk that drops the charge.
  task automatic test_idle_figures();
    bit ok;
    logic [CHUNK_PTR_W-1:0] ptr;
    do_init();
    repeat (3) do_alloc(1, 0, ok, ptr);
    do_alloc(2, 6, ok, ptr);
    do_alloc(0, 2, ok, ptr);
    for (int index = owned.size() - 1; index >= 3; index--) begin
      do_free(index);
      check_figures_at_idle($sformatf("free %0d", index));
    end
    do_alloc(2, 6, ok, ptr);
    do_alloc(0, 2, ok, ptr);
    wait_idle();

    u_dram.lose_failed_write = 1'b1;
    u_dram.fail_next_b = 1'b1;
    do_alloc(3, 1, ok, ptr);
    wait_idle();
    u_dram.lose_failed_write = 1'b0;
    model_fenced = 1'b1;
    for (int index = owned.size() - 1; index >= 0; index--) begin
      do_free(index);
      check_figures_at_idle($sformatf("fenced free %0d", index));
    end
    check_counters("idle figures");
    do_init();
  endtask

  // Reset with an allocation in flight, then an allocation in the first cycle after reset
  task automatic test_reset_mid_op();
    bit ok;
    logic [CHUNK_PTR_W-1:0] ptr;
    alloc_rsp_t rsp;
    random_ops(50, 30);
    @(negedge clk);
    alloc_valid      = 1'b1;
    alloc_req.tenant = 1;
    alloc_req.cclass = CHUNK_128B;
    current_class    = 1;
    @(posedge clk);
    while (!alloc_ready) @(posedge clk);
    #0.1;
    alloc_valid = 1'b0;
    repeat ($urandom_range(12, 2)) @(negedge clk);
    rst_n            = 1'b0;
    alloc_valid      = 1'b1;
    alloc_req.tenant = 2;
    alloc_req.cclass = CHUNK_256B;
    current_class    = 2;
    repeat (3) @(negedge clk);
    rsp_queue.delete();
    model_init();
    rst_n = 1'b1;
    @(posedge clk);
    while (!alloc_ready) @(posedge clk);
    #0.1;
    alloc_valid = 1'b0;
    while (rsp_queue.size() == 0) @(negedge clk);
    rsp = rsp_queue.pop_front();
    if (!model_alloc(2, 2, 0, ptr) || !rsp.ok || rsp.ptr != ptr) begin
      fail($sformatf("first alloc after reset gave ok=%0d ptr=%h, model %h", rsp.ok, rsp.ptr, ptr));
    end else begin
      chunk_t chunk;
      chunk.ptr = rsp.ptr;
      chunk.tenant = 2;
      chunk.cclass = 2;
      take_chunk(chunk);
    end
    random_ops(200, 40);
    check_counters("reset");
  endtask


  function automatic logic [31:0] magic_now();
    logic [DATA_W-1:0] beat;
    beat = u_dram.peek({CTRL_BASE, 6'd0});
    return beat[31:0];
  endfunction

  function automatic int owned_of(input int tenant, input int cclass);
    foreach (owned[index]) begin
      if (owned[index].tenant == tenant && owned[index].cclass == cclass) return index;
    end
    return -1;
  endfunction

  // After a flush, one change of each kind closes the image, so a restore after reset is refused:
  // a pop whose header then holds page data, a free, a carve, a merge and a failed allocation
  task automatic test_restore_after_change();
    bit ok;
    bit failed;
    logic [CHUNK_PTR_W-1:0] ptr;
    string names[5] = '{"pop", "free", "carve", "merge", "failed allocation"};
    for (int variant = 0; variant < 5; variant++) begin
      do_init();
      repeat (2) do_alloc(0, 6, ok, ptr);
      repeat (2) do_alloc(1, 2, ok, ptr);
      do_free(owned_of(1, 2));
      if (variant != 2 && variant != 4) do_free(owned_of(0, 6));
      do_flush();
      check_image($sformatf("before a %s", names[variant]));
      case (variant)
        0: begin
          do_alloc(2, 6, ok, ptr);
          wait_idle();
          u_dram.poke(ptr, {(DATA_W / 32) {32'h5A5A_A5A5}});
        end
        1: do_free(owned_of(0, 6));
        2: do_alloc(3, 0, ok, ptr);
        3: do_free(owned_of(1, 2));
        default: begin
          data_limit = DATA_BASE + 23'(model_frontier);
          do_alloc(3, 6, ok, ptr);
          if (ok) fail("allocation with no space answered ok");
          data_limit = DATA_BASE + 24;
        end
      endcase
      wait_idle();
      if (magic_now() != 0) fail($sformatf("a %s after a flush left the magic word", names[variant]));
      do_reset(3);
      do_restore(failed);
      if (!failed) fail($sformatf("restore accepted after a %s since the flush", names[variant]));
    end
    do_init();
  endtask

  // With nothing but a reservation since the flush, the image restores, and restores again
  task automatic test_restore_unchanged();
    bit ok;
    bit failed;
    logic [CHUNK_PTR_W-1:0] ptr;
    do_init();
    random_ops(30, 40);
    do_flush();
    check_image("unchanged");
    do_reserve(0, 1, 4096, ok);
    end_reservation(0);
    for (int round = 0; round < 2; round++) begin
      do_reset(3);
      do_restore(failed);
      if (failed) fail($sformatf("restore %0d of an unchanged image refused", round));
      check_counters("unchanged image restored");
    end
    do_alloc(2, 0, ok, ptr);
    wait_idle();
    do_reset(3);
    do_restore(failed);
    if (!failed) fail("restore accepted after an allocation since the last restore");
    do_init();
  endtask

  // The closing write goes first, alone, with the operation's tenant, and the answer waits for
  // its B. Init closes with tenant 0.
  task automatic test_close_order();
    bit ok;
    longint start;
    logic [CHUNK_PTR_W-1:0] ptr;
    do_init();
    random_ops(20, 40);
    do_alloc(3, 3, ok, ptr);
    for (int step = 0; step < 3; step++) begin
      do_flush();
      u_dram.extra_delay_next = 300;
      start = cycle;
      case (step)
        0: do_alloc(2, 1, ok, ptr);
        1: begin
          do_free(owned_of(3, 3));
          wait_idle();
        end
        default: do_init();
      endcase
      if (cycle - start < 300) fail($sformatf("operation %0d ended before its closing B", step));
      if (!first_write_seen || first_write_addr != {CTRL_BASE, 12'd0} ||
          first_write_tenant != TENANT_W'((step == 0) ? 2 : (step == 1) ? 3 : 0)) begin
        fail($sformatf("first write after flush %0d is to %h for tenant %0d", step,
                       first_write_addr, first_write_tenant));
      end
      if (magic_now() != 0) fail($sformatf("operation %0d did not close the control block", step));
    end
  endtask

  // Reset and restore after a closing write answered with an error: the flush image comes back
  // when the write was lost, and is refused when it landed
  task automatic restore_after_close_error(input bit lose, input string where);
    bit failed;
    do_reset(3);
    do_restore(failed);
    if (lose) begin
      if (failed) fail($sformatf("%s: the flush image was refused", where));
      model_load();
      check_counters({where, ", restored"});
      check_ownership({where, ", restored"});
    end else if (!failed) begin
      fail($sformatf("%s: restore accepted", where));
    end
  endtask

  // An error on the closing write fences the operation from its start: a carve is refused and a
  // free writes nothing. A lost close leaves the flush image to restore, a landed one does not.
  task automatic test_close_error();
    bit ok;
    bit failed;
    int writes_before;
    string where;
    logic [CHUNK_PTR_W-1:0] ptr;
    alloc_rsp_t rsp;
    for (int lose = 0; lose < 2; lose++) begin
      for (int variant = 0; variant < 2; variant++) begin
        where = $sformatf("%s with a %s closing write", variant ? "free" : "carve",
                          lose ? "lost" : "landed");
        do_init();
        repeat (2) do_alloc(0, 6, ok, ptr);
        do_alloc(1, 0, ok, ptr);
        do_flush();
        model_save();
        u_dram.lose_failed_write = lose;
        u_dram.fail_next_b = 1'b1;
        writes_before = u_dram.writes_seen;
        model_fenced = 1'b1;
        if (variant == 0) begin
          raw_alloc(3, 6, rsp);
          check_alloc(3, 6, rsp, ok, ptr);
        end else begin
          do_free(owned_of(0, 6));
        end
        wait_idle();
        u_dram.lose_failed_write = 1'b0;
        if (u_dram.writes_seen != writes_before + 1) begin
          fail($sformatf("%s: %0d writes", where, u_dram.writes_seen - writes_before));
        end
        check_counters(where);
        restore_after_close_error(lose, where);
      end
    end
    do_init();
  endtask

  // Random traffic, then a flush whose magic write is answered with an error but lands, which
  // fences the allocator with the image flag set
  task automatic flush_failed_magic();
    do_init();
    random_ops(30, 40);
    wait_idle();
    u_dram.failed_write = 1'b0;
    u_dram.access_count = 0;
    u_dram.fail_access_at = 6;
    do_flush();
    u_dram.fail_access_at = 0;
  endtask

  // A magic write answered with an error may have landed, so init closes that image
  task automatic test_magic_error();
    bit failed;
    flush_failed_magic();
    if (!u_dram.failed_write || magic_now() != MAGIC) fail("magic write error not injected");
    do_init();
    if (magic_now() != 0) fail("init left the image of a failed magic write restorable");
    random_ops(20, 30);
    wait_idle();
    do_reset(3);
    do_restore(failed);
    if (!failed) fail("restore accepted after init and traffic");
    do_init();
  endtask

  // Init closes before it reports done, and a failed close leaves it fenced with the image whole
  task automatic test_init_close();
    bit failed;
    do_init();
    random_ops(20, 40);
    do_flush();
    do_init();
    if (magic_now() != 0) fail("init done before the control block was closed");
    do_reset(3);
    do_restore(failed);
    if (!failed) fail("restore accepted after init");

    do_init();
    random_ops(20, 40);
    do_flush();
    model_save();
    u_dram.lose_failed_write = 1'b1;
    u_dram.fail_next_b = 1'b1;
    do_init();
    u_dram.lose_failed_write = 1'b0;
    model_fenced = 1'b1;
    if (!fenced) fail("init with a failed closing write ended without the fence");
    check_counters("init with a failed close");
    do_reset(3);
    do_restore(failed);
    if (failed) fail("flush image refused after init with a failed close");
    model_load();
    check_counters("restored after init with a failed close");
    do_init();
  endtask

  // The close goes to the block that the flush wrote, even after CTRL_BASE has moved
  task automatic test_ctrl_base_moved();
    bit ok;
    logic [CHUNK_PTR_W-1:0] ptr;
    logic [DATA_W-1:0] moved_before;
    do_init();
    random_ops(10, 40);
    do_flush();
    ctrl_base_in = MOVED_BASE;
    moved_before = u_dram.peek({MOVED_BASE, 6'd0});
    do_alloc(1, 0, ok, ptr);
    wait_idle();
    if (magic_now() != 0) fail("closing write missed the flushed control block");
    if (u_dram.peek({MOVED_BASE, 6'd0}) != moved_before) fail("closing write went to the moved base");
    ctrl_base_in = CTRL_BASE;
    do_init();
  endtask

  // Reset at many points around the closing write: the restore succeeds with the flush image
  // exactly when the close had not landed
  task automatic test_close_reset();
    bit failed;
    bit landed;
    for (int offset = 0; offset < 60; offset += 3) begin
      do_init();
      random_ops(10, 40);
      do_flush();
      model_save();
      u_dram.extra_delay_next = 20;
      @(negedge clk);
      alloc_valid      = 1'b1;
      alloc_req.job    = '0;
      alloc_req.tenant = 2;
      alloc_req.cclass = CHUNK_128B;
      current_class    = 1;
      @(posedge clk);
      while (!alloc_ready) @(posedge clk);
      #0.1;
      alloc_valid = 1'b0;
      repeat (offset) @(negedge clk);
      landed = (magic_now() == 0);
      do_reset(3);
      rsp_queue.delete();
      do_restore(failed);
      if (landed && !failed) fail($sformatf("restore accepted %0d cycles into a closing allocation", offset));
      if (!landed && failed) fail($sformatf("restore refused %0d cycles into a closing allocation", offset));
      if (!failed) begin
        model_load();
        check_counters($sformatf("restored %0d cycles into a closing allocation", offset));
      end
    end
    do_init();
  endtask

  // A close request on the allocation channel, and the cycle in which it was taken
  task automatic raw_close(input int job, input int tenant, output alloc_rsp_t rsp,
                           output longint taken, output int reads_taken, output int writes_taken);
    @(negedge clk);
    alloc_valid      = 1'b1;
    alloc_req        = '0;
    alloc_req.close  = 1'b1;
    alloc_req.job    = JOB_W'(job);
    alloc_req.tenant = TENANT_W'(tenant);
    alloc_req.cclass = chunk_class_e'($urandom_range(6));
    @(posedge clk);
    while (!alloc_ready) @(posedge clk);
    taken        = cycle;
    reads_taken  = u_dram.reads_seen;
    writes_taken = u_dram.writes_seen;
    #0.1;
    alloc_valid     = 1'b0;
    alloc_req.close = 1'b0;
    while (rsp_queue.size() == 0) @(negedge clk);
    rsp = rsp_queue.pop_front();
  endtask

  // One close request: its answer and job, how long it took, and the DRAM accesses made from
  // the cycle it was taken, when every write of an earlier operation has been issued
  task automatic check_close(input int job, input int tenant, input bit expected_ok,
                             input int min_cycles, input int max_cycles, input int writes,
                             input string where);
    alloc_rsp_t rsp;
    longint taken;
    int reads_before;
    int writes_before;
    raw_close(job, tenant, rsp, taken, reads_before, writes_before);
    if (rsp.job != JOB_W'(job)) fail($sformatf("%s: answer for job %0d", where, rsp.job));
    if (rsp.ok != expected_ok || rsp.err != !expected_ok) begin
      fail($sformatf("%s: answered ok=%0d err=%0d, expected ok=%0d", where, rsp.ok, rsp.err,
                     expected_ok));
    end
    if (cycle - taken < min_cycles || cycle - taken > max_cycles) begin
      fail($sformatf("%s: answered %0d cycles after it was taken, expected %0d to %0d", where,
                     cycle - taken, min_cycles, max_cycles));
    end
    wait_idle();
    if (u_dram.reads_seen != reads_before) fail($sformatf("%s: DRAM read", where));
    if (u_dram.writes_seen != writes_before + writes) begin
      fail($sformatf("%s: %0d writes, expected %0d", where, u_dram.writes_seen - writes_before,
                     writes));
    end
  endtask

  // Close requests allocate nothing and change no list, count or charge. With the image flag
  // set the request makes the closing write and is answered after its B: ok on OKAY, err on an
  // error B, which fences. With the flag clear it is answered ok at once, and fenced with the
  // flag set it is answered err at once, both without a DRAM access.
  task automatic test_close_request();
    bit ok;
    bit failed;
    logic [CHUNK_PTR_W-1:0] ptr;
    alloc_rsp_t first;
    alloc_rsp_t second;
    longint first_taken;
    longint second_taken;
    int writes_before;
    string where;

    // Flag set after a flush: the close waits for its held B, and no figure moves
    do_init();
    random_ops(40, 40);
    do_flush();
    u_dram.extra_delay_next = 300;
    check_close(1, 2, 1'b1, 300, 1000, 1, "close after a flush");
    if (magic_now() != 0) fail("close after a flush: the control block is still valid");
    if (!first_write_seen || first_write_addr != {CTRL_BASE, 12'd0} || first_write_tenant != 2) begin
      fail($sformatf("close after a flush: first write to %h for tenant %0d", first_write_addr,
                     first_write_tenant));
    end
    check_counters("close after a flush");
    check_ownership("close after a flush");

    // Flag clear: at once, also with writes of a free still outstanding
    check_close(0, 1, 1'b1, 1, 4, 0, "close of a closed block");
    do_free(owned.size() - 1);
    check_close(1, 3, 1'b1, 1, 4, 0, "close behind a free");
    random_ops(40, 40);
    check_counters("operations after close requests");
    do_flush();
    check_image("after close requests");

    // A second request while the closing write is in flight waits for it and finds the block
    // closed, so one write serves both
    u_dram.extra_delay_next = 300;
    writes_before = u_dram.writes_seen;
    @(negedge clk);
    alloc_valid      = 1'b1;
    alloc_req        = '0;
    alloc_req.close  = 1'b1;
    alloc_req.tenant = 1;
    @(posedge clk);
    while (!alloc_ready) @(posedge clk);
    first_taken = cycle;
    #0.1;
    alloc_req.job    = 1;
    alloc_req.tenant = 3;
    @(posedge clk);
    while (!alloc_ready) @(posedge clk);
    second_taken = cycle;
    #0.1;
    alloc_valid     = 1'b0;
    alloc_req.close = 1'b0;
    while (rsp_queue.size() < 2) @(negedge clk);
    first  = rsp_queue.pop_front();
    second = rsp_queue.pop_front();
    if (first.job != 0 || !first.ok || second.job != 1 || !second.ok || second.err) begin
      fail($sformatf("two close requests: answers %p and %p", first, second));
    end
    if (second_taken - first_taken < 300) fail("two close requests: the second was taken early");
    wait_idle();
    if (u_dram.writes_seen != writes_before + 1) begin
      fail($sformatf("two close requests: %0d writes", u_dram.writes_seen - writes_before));
    end
    check_counters("two close requests");

    // A closed image is refused after reset
    do_flush();
    check_close(0, 0, 1'b1, 40, 1000, 1, "close before a reset");
    do_reset(3);
    do_restore(failed);
    if (!failed) fail("restore accepted after a close request");
    model_init();
    do_init();

    // Flag set after a restore, and after reset
    random_ops(30, 40);
    do_flush();
    model_save();
    do_reset(3);
    do_restore(failed);
    if (failed) fail("close request test: unchanged image refused");
    model_load();
    check_close(1, 0, 1'b1, 40, 1000, 1, "close after a restore");
    check_counters("close after a restore");
    do_reset(3);
    model_init();
    repeat (2) @(negedge clk);
    check_close(0, 3, 1'b1, 40, 1000, 1, "close after reset");
    do_init();

    // An error B fences and is answered err. A lost close leaves the flush image to restore,
    // and a second request, fenced with the flag still set, is refused without a write.
    for (int lose = 0; lose < 2; lose++) begin
      where = $sformatf("close with a %s error B", lose ? "lost" : "landed");
      do_init();
      random_ops(30, 40);
      do_flush();
      model_save();
      u_dram.lose_failed_write = lose;
      u_dram.fail_next_b = 1'b1;
      check_close(lose, 2, 1'b0, 40, 1000, 1, where);
      u_dram.lose_failed_write = 1'b0;
      model_fenced = 1'b1;
      check_counters(where);
      check_close(1 - lose, 1, 1'b0, 1, 4, 0, {where, ", then fenced"});
      check_counters({where, ", then fenced"});
      restore_after_close_error(lose, where);
    end

    // Fenced with the flag set by a flush whose magic write failed: refused, no write
    flush_failed_magic();
    model_fenced = 1'b1;
    check_close(0, 1, 1'b0, 1, 4, 0, "close after a failed magic write");
    if (magic_now() != MAGIC) fail("close after a failed magic write: the image was written");

    // Fenced with the flag clear: the block is closed, so ok at once
    do_init();
    random_ops(30, 40);
    wait_idle();
    u_dram.fail_next_b = 1'b1;
    do_alloc(2, 3, ok, ptr);
    wait_idle();
    model_fenced = 1'b1;
    check_close(1, 2, 1'b1, 1, 4, 0, "close while fenced with the block closed");
    check_counters("close while fenced with the block closed");
    do_init();
  endtask

  // Largest class of a non-empty list of the tenant, or -1
  function automatic int largest_free(input int tenant);
    int largest;
    largest = -1;
    for (int cclass = 0; cclass < 6; cclass++) begin
      if (model_list[list_of(tenant, cclass)].size() != 0) largest = cclass;
    end
    return largest;
  endfunction

  // Each tenant fills one frame with a random mix of classes, then every chunk is freed in
  // random order and every frame must come back whole to the shared list
  task automatic test_coalesce(input int rounds);
    bit ok;
    logic [CHUNK_PTR_W-1:0] ptr;
    int filling;
    int tenant;
    int largest;
    int shared_before;
    for (int round = 0; round < rounds; round++) begin
      do_init();
      for (tenant = 0; tenant < NUM_TENANTS; tenant++) begin
        do_alloc(tenant, $urandom_range(5), ok, ptr);
      end
      filling = 1;
      while (filling != 0) begin
        filling = 0;
        for (tenant = 0; tenant < NUM_TENANTS; tenant++) begin
          largest = largest_free(tenant);
          if (largest >= 0) begin
            do_alloc(tenant, $urandom_range(largest), ok, ptr);
            filling++;
          end
        end
      end
      if (model_frontier != NUM_TENANTS) fail("coalesce: filling carved more than one frame each");
      check_counters("coalesce filled");
      owned.shuffle();
      while (owned.size() != 0) begin
        do_free($urandom_range(owned.size() - 1));
      end
      check_counters("coalesce freed");
      if (model_list[SHARED_LIST].size() != NUM_TENANTS) begin
        fail($sformatf(
             "coalesce: %0d whole frames on the shared list, not %0d",
             model_list[SHARED_LIST].size(),
             NUM_TENANTS
             ));
      end
      for (tenant = 0; tenant < NUM_TENANTS; tenant++) begin
        if (usage[tenant] != 0) fail($sformatf("coalesce: tenant %0d still charged", tenant));
      end
      if (round == 0) begin
        do_flush();
        check_image("coalesce");
      end
      // Another tenant now takes the returned frames whole
      shared_before = model_frontier;
      for (int frame = 0; frame < NUM_TENANTS; frame++) begin
        do_alloc((round + 1) % NUM_TENANTS, 6, ok, ptr);
      end
      if (model_frontier != shared_before) fail("coalesce: returned frames were not reused");
      check_counters("coalesce reused");
    end
  endtask

  // One tenant fragments its frames: freed halves keep charging whole frames, so its quota
  // stops it and the other tenants still get the frames their quotas promise
  task automatic test_fragmentation();
    bit ok;
    logic [CHUNK_PTR_W-1:0] ptr;
    int halves[$];
    data_limit = DATA_BASE + 24;
    do_init();
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) quota[tenant] = 6 * 4096;
    for (int chunk = 0; chunk < 12; chunk++) begin
      do_reserve(0, 0, 2048, ok);
      if (!ok) fail("fragmentation: 2 KB job within the quota refused");
      do_alloc(0, 5, ok, ptr);
      end_reservation(0);
    end
    do_reserve(0, 0, 2048, ok);
    if (ok) fail("fragmentation: a seventh frame granted past the quota");
    // Free the lower half of every frame
    for (int index = owned.size() - 1; index >= 0; index--) begin
      if (owned[index].ptr[5] == 1'b0) halves.push_back(index);
    end
    foreach (halves[index]) do_free(halves[index]);
    check_counters("fragmented");
    if (usage[0] != 6 * 4096 || chunk_bytes[0] != 6 * 2048) begin
      fail($sformatf("fragmentation: charge %0d and chunk bytes %0d", usage[0], chunk_bytes[0]));
    end
    do_reserve(0, 0, 4096, ok);
    if (ok) fail("fragmentation: a whole page granted while the frames held fill the quota");
    do_reserve(0, 0, 2048, ok);
    if (!ok) fail("fragmentation: a 2 KB job refused although a free 2 KB chunk of its own fits");
    do_alloc(0, 5, ok, ptr);
    end_reservation(0);
    for (int tenant = 1; tenant < NUM_TENANTS; tenant++) begin
      for (int page = 0; page < 6; page++) begin
        do_reserve(1, tenant, 4096, ok);
        if (!ok) fail($sformatf("fragmentation: tenant %0d refused under its quota", tenant));
        do_alloc(tenant, 6, ok, ptr);
        if (!ok) fail($sformatf("fragmentation: no frame for tenant %0d under its quota", tenant));
        end_reservation(1);
      end
    end
    check_counters("quotas used");
    // Freeing the rest returns tenant 0's frames to the shared list
    for (int index = owned.size() - 1; index >= 0; index--) begin
      if (owned[index].tenant == 0) do_free(index);
    end
    check_counters("fragmentation freed");
    if (usage[0] != 0 || model_list[SHARED_LIST].size() != 6) begin
      fail("fragmentation: tenant 0's frames did not return to the shared list");
    end
    for (int tenant = 0; tenant < NUM_TENANTS; tenant++) quota[tenant] = 0;
  endtask

  // Reservation rounding, the own-chunk rule, frames taken out of a live reservation, and
  // jobs that grow nothing
  task automatic test_frame_quota();
    bit ok;
    logic [CHUNK_PTR_W-1:0] ptr;
    do_init();
    quota[2] = 8192;
    do_alloc(2, 0, ok, ptr);
    do_reserve(0, 2, 8192, ok);
    if (ok) fail("frame quota: two frames granted with one charged and two allowed");
    do_reserve(0, 2, 64, ok);
    if (!ok) fail("frame quota: 64 B served from the tenant's own chunks refused");
    end_reservation(0);
    do_reserve(0, 2, 4096, ok);
    if (!ok) fail("frame quota: one frame refused with one charged and two allowed");
    do_reserve(1, 2, 64, ok);
    if (ok) fail("frame quota: own chunk granted while another job of the tenant is live");
    forced_job = 0;
    do_alloc(2, 6, ok, ptr);
    forced_job = -1;
    end_reservation(0);
    do_reserve(1, 2, 64, ok);
    if (!ok) fail("frame quota: own chunk refused at the quota with no other job live");
    end_reservation(1);
    do_reserve(1, 2, 4096, ok);
    if (ok) fail("frame quota: a frame granted past the quota");

    // A charged frame comes out of its job's reservation
    quota[2] = 16384;
    do_reserve(0, 2, 4096, ok);
    do_reserve(1, 2, 4096, ok);
    if (!ok) fail("frame quota: second job refused within the quota");
    end_reservation(1);
    forced_job = 0;
    do_alloc(2, 6, ok, ptr);
    forced_job = -1;
    do_reserve(1, 2, 4096, ok);
    if (!ok) fail("frame quota: a frame already charged was counted twice");
    end_reservation(1);
    end_reservation(0);

    // Growth is rounded up to whole frames, also against a quota that is not frame aligned
    do_init();
    quota[2] = 8192;
    do_alloc(2, 6, ok, ptr);
    do_reserve(0, 2, 64, ok);
    if (!ok) fail("frame quota: 64 B refused with a frame of room");
    do_reserve(1, 2, 64, ok);
    if (ok) fail("frame quota: two 64 B jobs granted on one frame of room");
    end_reservation(0);
    quota[2] = 6000;
    do_reserve(0, 2, 64, ok);
    if (ok) fail("frame quota: 64 B granted with less than a frame of room");

    // A job that grows nothing is never refused, even past the quota
    quota[2] = 4096;
    do_reserve(0, 2, 0, ok);
    if (!ok) fail("frame quota: job without growth refused");
    end_reservation(0);
    quota[2] = 0;
    check_counters("frame quota");
  endtask

  // Free frame bytes against FREE_WMARK, and each tenant's charge against its own watermark
  task automatic test_watermarks();
    bit ok;
    logic [CHUNK_PTR_W-1:0] ptr;
    data_limit = DATA_BASE + 24;
    do_init();
    free_wmark = 20 * 4096;
    usage_wmark[1] = 8192;
    usage_wmark[2] = 0;
    check_counters("watermarks idle");
    if (low_space) fail("low space with every frame free");
    repeat (4) do_alloc(1, 6, ok, ptr);
    check_counters("twenty frames free");
    if (low_space) fail("low space raised at the watermark");
    if (!usage_over[1]) fail("usage watermark not passed at 16 KB over 8 KB");
    do_free(owned.size() - 1);
    do_free(owned.size() - 1);
    check_counters("two frames back");
    if (usage_over[1]) fail("usage watermark still passed at its own value");
    do_alloc(2, 0, ok, ptr);
    repeat (3) do_alloc(2, 6, ok, ptr);
    check_counters("nineteen frames free");
    if (!low_space) fail("low space not raised below the watermark");
    if (usage_over[2]) fail("usage watermark of 0 raised its flag");
    while (owned.size() != 0) do_free(owned.size() - 1);
    check_counters("watermarks freed");
    if (low_space) fail("low space still raised after the frames came back");
    free_wmark  = '0;
    usage_wmark = '0;
  endtask

  // Random jobs: reserve, allocate, free and end, against the model's reservation rule
  task automatic test_random_quota(input int count);
    bit ok;
    logic [CHUNK_PTR_W-1:0] ptr;
    int job;
    int tenant;
    int cclass;
    int draw;
    longint grow;
    data_limit = DATA_BASE + 24;
    do_init();
    for (int index = 0; index < NUM_TENANTS; index++) begin
      quota[index] = USAGE_W'(4096 * $urandom_range(3, 8));
    end
    for (int op = 0; op < count; op++) begin
      draw = $urandom_range(99);
      job  = $urandom_range(NUM_JOBS - 1);
      if (draw < 30 && !model_resv_live[job]) begin
        tenant = $urandom_range(NUM_TENANTS - 1);
        cclass = $urandom_range(7);
        grow   = (cclass == 7) ? longint'($urandom_range(9000)) : longint'(64 << cclass);
        do_reserve(job, tenant, grow, ok);
      end else if (draw < 40 && model_resv_live[job]) begin
        end_reservation(job);
      end else if (draw < 70 && model_resv_live[job]) begin
        forced_job = job;
        do_alloc(model_resv_tenant[job], random_class(), ok, ptr);
        forced_job = -1;
      end else if (owned.size() != 0) begin
        do_free($urandom_range(owned.size() - 1));
      end
      if ($test$plusargs("check_each")) check_counters($sformatf("random quota op %0d", op));
    end
    for (job = 0; job < NUM_JOBS; job++) begin
      if (model_resv_live[job]) end_reservation(job);
    end
    check_counters("random quota");
    quota = '0;
  endtask

  // Jobs that allocate exactly the chunks they reserved for, with frees in between. Every
  // allocation is covered by a reservation, so no tenant's charge may pass its quota.
  task automatic test_quota_jobs(input int count);
    bit ok;
    logic [CHUNK_PTR_W-1:0] ptr;
    int plan[NUM_JOBS][$];
    int job;
    int tenant;
    int chunks;
    int draw;
    longint grow;
    data_limit = DATA_BASE + 24;
    do_init();
    for (int index = 0; index < NUM_TENANTS; index++) begin
      quota[index] = USAGE_W'(4096 * $urandom_range(2, 6));
    end
    for (int op = 0; op < count; op++) begin
      draw = $urandom_range(99);
      job  = $urandom_range(NUM_JOBS - 1);
      if (draw < 35 && !model_resv_live[job]) begin
        // One chunk of any class, or up to four blocks of at most 1 KB as a demotion writes
        tenant = $urandom_range(NUM_TENANTS - 1);
        chunks = $urandom_range(1, 4);
        plan[job].delete();
        grow = 0;
        for (int chunk = 0; chunk < chunks; chunk++) begin
          plan[job].push_back((chunks == 1) ? $urandom_range(6) : $urandom_range(4));
          grow += 64 << plan[job][chunk];
        end
        do_reserve(job, tenant, grow, ok);
      end else if (draw < 75 && model_resv_live[job]) begin
        if (plan[job].size() != 0) begin
          forced_job = job;
          do_alloc(model_resv_tenant[job], plan[job].pop_front(), ok, ptr);
          forced_job = -1;
        end else begin
          end_reservation(job);
        end
      end else if (owned.size() != 0) begin
        do_free($urandom_range(owned.size() - 1));
      end
      for (tenant = 0; tenant < NUM_TENANTS; tenant++) begin
        if (model_charge(tenant) > longint'(quota[tenant])) begin
          fail($sformatf(
               "quota jobs: tenant %0d charged %0d past its quota %0d",
               tenant,
               model_charge(
                   tenant
               ),
               quota[tenant]
               ));
        end
      end
    end
    for (job = 0; job < NUM_JOBS; job++) begin
      if (model_resv_live[job]) end_reservation(job);
    end
    check_counters("quota jobs");
    quota = '0;
  endtask

  initial begin
    int ops;
    bit ok;
    logic [CHUNK_PTR_W-1:0] ptr;
    if (!$value$plusargs("ops=%d", ops)) ops = 2000;
    cycle            = 0;
    errors           = 0;
    allocs_ok        = 0;
    allocs_refused   = 0;
    frees_done       = 0;
    splits_seen      = 0;
    meta_errs_seen   = 0;
    checking_handout = 1'b1;
    refusals_seen    = '{default: 0};
    rst_n            = 1'b0;
    alloc_valid      = 1'b0;
    alloc_req        = '0;
    free_valid       = 1'b0;
    free_req         = '0;
    resv_valid       = 1'b0;
    resv_req         = '0;
    resv_end_valid   = 1'b0;
    resv_end_job     = '0;
    init_start       = 1'b0;
    restore_start    = 1'b0;
    flush_start      = 1'b0;
    quota            = '0;
    free_wmark       = '0;
    usage_wmark      = '0;
    forced_job       = -1;
    merges_seen      = 0;
    record_writes    = 0;
    frames_returned  = 0;
    resv_checked     = 0;
    data_limit       = DATA_BASE + 24;
    ctrl_base_in     = CTRL_BASE;
    first_write_seen = 1'b1;
    resv_rsp_seen    = 1'b0;
    resv_rsp_ok_seen = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    do_init();

    $display("tb_alloc: cycle %0d, test_empty_class", cycle);
    test_empty_class();
    $display("tb_alloc: cycle %0d, test_tenant_frames", cycle);
    test_tenant_frames();
    $display("tb_alloc: cycle %0d, test_cached_heads", cycle);
    test_cached_heads();
    $display("tb_alloc: cycle %0d, test_free_with_alloc", cycle);
    test_free_with_alloc();
    $display("tb_alloc: cycle %0d, test_no_space", cycle);
    test_no_space();
    do_init();
    $display("tb_alloc: cycle %0d, test_random", cycle);
    test_random(ops);
    $display("tb_alloc: cycle %0d, test_flush_restore", cycle);
    test_flush_restore();
    $display("tb_alloc: cycle %0d, test_bad_magic", cycle);
    test_bad_magic();
    $display("tb_alloc: cycle %0d, test_quota", cycle);
    test_quota();
    $display("tb_alloc: cycle %0d, test_quota_restart", cycle);
    test_quota_restart();
    $display("tb_alloc: cycle %0d, test_quota_frame_charge", cycle);
    test_quota_frame_charge();
    $display("tb_alloc: cycle %0d, test_meta_error", cycle);
    test_meta_error();
    $display("tb_alloc: cycle %0d, test_error_injection", cycle);
    test_error_injection();
    $display("tb_alloc: cycle %0d, test_fence", cycle);
    test_fence();
    $display("tb_alloc: cycle %0d, test_coalesce", cycle);
    test_coalesce(4);
    $display("tb_alloc: cycle %0d, test_fragmentation", cycle);
    test_fragmentation();
    $display("tb_alloc: cycle %0d, test_frame_quota", cycle);
    test_frame_quota();
    $display("tb_alloc: cycle %0d, test_watermarks", cycle);
    test_watermarks();
    $display("tb_alloc: cycle %0d, test_random_quota", cycle);
    test_random_quota(ops / 2);
    $display("tb_alloc: cycle %0d, test_quota_jobs", cycle);
    test_quota_jobs(ops);
    $display("tb_alloc: cycle %0d, test_idle_figures", cycle);
    test_idle_figures();
    $display("tb_alloc: cycle %0d, test_reset_mid_op", cycle);
    test_reset_mid_op();
    $display("tb_alloc: cycle %0d, test_restore_after_change", cycle);
    test_restore_after_change();
    $display("tb_alloc: cycle %0d, test_restore_unchanged", cycle);
    test_restore_unchanged();
    $display("tb_alloc: cycle %0d, test_close_order", cycle);
    test_close_order();
    $display("tb_alloc: cycle %0d, test_close_error", cycle);
    test_close_error();
    $display("tb_alloc: cycle %0d, test_magic_error", cycle);
    test_magic_error();
    $display("tb_alloc: cycle %0d, test_init_close", cycle);
    test_init_close();
    $display("tb_alloc: cycle %0d, test_ctrl_base_moved", cycle);
    test_ctrl_base_moved();
    $display("tb_alloc: cycle %0d, test_close_reset", cycle);
    test_close_reset();
    $display("tb_alloc: cycle %0d, test_close_request", cycle);
    test_close_request();
    do_alloc(0, 0, ok, ptr);
    check_counters("end");

    $display(
        "tb_alloc: %0d allocations, %0d refused, %0d frees, %0d splits, %0d merges, %0d frames returned, %0d reservations, %0d DRAM reads, %0d writes, %0d cycles",
        allocs_ok, allocs_refused, frees_done, splits_seen, merges_seen, frames_returned,
        resv_checked, u_dram.reads_seen, u_dram.writes_seen, cycle);
    if (errors != 0 || u_dram.errors != 0) begin
      $error("tb_alloc: FAIL, %0d errors, %0d in the DRAM model", errors, u_dram.errors);
    end else begin
      $display("tb_alloc: PASS");
    end
    $finish;
  end

endmodule
