// Epoch scanner. An epoch refills every tenant's tokens and walks the enabled partitions in two
// rounds, reading a word of access bits and a word of hot bits per cycle. A region whose access bit
// stayed clear and whose hot bit is set is looked up page by page, four lookups in flight, and
// its HOT pages are queued for demotion in page order while the tenant has tokens. A tenant that
// ran out resumes after its last demoted page in the next scan and wraps round its partition.
module imc_migrate_scan
  import imc_pkg::*;
#(
    parameter int SET_LANES = 3
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic             i_mark_valid,
    input logic [HPN_W-1:0] i_mark_hpn,

    input  logic [SET_LANES-1:0]            i_hot_set_valid,
    input  logic [SET_LANES-1:0][HPN_W-1:0] i_hot_set_hpn,
    output logic                            o_hot_set_ready,

    input logic [31:0] i_epoch_cycles,
    input logic        i_epoch_cmd,
    input logic        i_bits_unknown,
    input logic        i_bits_restore,
    input logic        i_pause,

    input logic [NUM_TENANTS-1:0]            i_tenant_en,
    input logic [NUM_TENANTS-1:0][HPN_W-1:0] i_part_base,
    input logic [NUM_TENANTS-1:0][HPN_W-1:0] i_part_limit,

    input  logic [NUM_TENANTS-1:0][15:0] i_demote_tokens,
    output logic [NUM_TENANTS-1:0][15:0] o_tokens_left,

    output logic o_epoch_started,
    output logic o_epoch_skipped,
    output logic o_scan_busy,
    output logic o_sweep_busy,
    output logic o_idle,

    output logic        o_lookup_valid,
    input  logic        i_lookup_ready,
    output job_lookup_t o_lookup,

    input logic       i_entry_valid,
    input job_entry_t i_entry,

    output logic        o_demote_valid,
    input  logic        i_demote_ready,
    output demote_req_t o_demote
);

  localparam int PAGE_IDX_W = 6;
  localparam int REGION_IDX_W = 6;
  localparam int REGIONS_PER_WORD = 2 ** REGION_IDX_W;
  localparam int REGION_W = HPN_W - PAGE_IDX_W;
  localparam int WORD_W = REGION_W - REGION_IDX_W;
  localparam int TOKEN_W = 16;
  localparam int FIFO_DEPTH = 4;
  localparam int FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int SLOT_W = $clog2(SCAN_SLOTS);
  localparam int RECORDS = 2;
  localparam int SAVES = 3 * NUM_TENANTS;
  localparam int SAVE_W = $clog2(SAVES);

  typedef logic [REGIONS_PER_WORD-1:0] word_bits_t;

  // Word and region of a page
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [WORD_W-1:0] word_of(input logic [HPN_W-1:0] hpn);
    return hpn[HPN_W-1-:WORD_W];
  endfunction

  function automatic logic [REGION_W-1:0] region_of(input logic [HPN_W-1:0] hpn);
    return hpn[HPN_W-1:PAGE_IDX_W];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Partition bounds, registered from the configuration
  logic [NUM_TENANTS-1:0] part_on_r;
  logic [NUM_TENANTS-1:0][HPN_W-1:0] base_r;
  logic [NUM_TENANTS-1:0][HPN_W-1:0] last_page_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      part_on_r <= '0;
    end else begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        part_on_r[t] <= i_tenant_en[t] && (i_part_limit[t] > i_part_base[t]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      base_r[t] <= i_part_base[t];
      last_page_r[t] <= i_part_limit[t] - 1'b1;
    end
  end

  // Epoch timer. It holds its count while paused.
  logic timer_on_r;
  logic [31:0] timer_last_r;
  logic [31:0] timer_count_r;
  logic timer_expire;

  // The limit is registered, so a new value takes effect a cycle late, but 0 stops at once
  assign timer_expire = timer_on_r && (i_epoch_cycles != '0) && !i_pause &&
      (timer_count_r >= timer_last_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      timer_on_r    <= 1'b0;
      timer_last_r  <= '0;
      timer_count_r <= '0;
    end else begin
      timer_on_r   <= (i_epoch_cycles != '0);
      timer_last_r <= i_epoch_cycles - 1'b1;
      if (!timer_on_r || timer_expire) begin
        timer_count_r <= '0;
      end else if (!i_pause) begin
        timer_count_r <= timer_count_r + 1'b1;
      end
    end
  end

  // Epoch start or skip
  logic scan_busy_r;
  logic scan_end;
  logic epoch_event;
  logic epoch_start;
  logic epoch_skip;
  logic unknown_r;
  logic only_clear_r;
  logic no_clear_r;
  logic [NUM_TENANTS-1:0][TOKEN_W-1:0] tokens_r;
  logic [NUM_TENANTS-1:0] token_take;
  logic [NUM_TENANTS-1:0] has_token;

  assign epoch_event = timer_expire || i_epoch_cmd;
  assign epoch_skip  = epoch_event && (scan_busy_r || i_pause);
  assign epoch_start = epoch_event && !epoch_skip;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scan_busy_r     <= 1'b0;
      unknown_r       <= 1'b0;
      only_clear_r    <= 1'b0;
      no_clear_r      <= 1'b0;
      o_epoch_started <= 1'b0;
      o_epoch_skipped <= 1'b0;
    end else begin
      o_epoch_started <= epoch_start;
      o_epoch_skipped <= epoch_skip;
      if (epoch_start) begin
        scan_busy_r  <= 1'b1;
        only_clear_r <= unknown_r || i_bits_unknown;
        unknown_r    <= 1'b0;
        no_clear_r   <= i_bits_unknown;
      end else begin
        if (scan_end) begin
          scan_busy_r <= 1'b0;
        end
        if (i_bits_unknown) begin
          unknown_r  <= 1'b1;
          no_clear_r <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tokens_r <= '0;
    end else if (epoch_start) begin
      tokens_r <= i_demote_tokens;
    end else begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        if (token_take[t]) begin
          tokens_r[t] <= tokens_r[t] - 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      has_token[t] = (tokens_r[t] != '0);
    end
  end

  // Busy shows in the cycle the epoch starts, so a STATUS read set up in that cycle sees it
  assign o_tokens_left = tokens_r;
  assign o_scan_busy   = scan_busy_r || epoch_start;

  // Resume points. The point noted when a tenant's tokens run out is used by the next scan only.
  logic [NUM_TENANTS-1:0] note_valid_r;
  logic [NUM_TENANTS-1:0][HPN_W-1:0] note_last_r;
  logic [NUM_TENANTS-1:0][HPN_W-1:0] resume_last_r;
  logic [NUM_TENANTS-1:0][HPN_W-1:0] resume_next_r;
  logic [NUM_TENANTS-1:0] resume_ok_r;
  logic run_out;
  logic [TENANT_W-1:0] run_out_tenant;
  logic [HPN_W-1:0] run_out_hpn;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      note_valid_r <= '0;
      resume_ok_r  <= '0;
    end else begin
      // INIT and RESTORE forget the points, but the running scan keeps its walk
      if (i_bits_unknown) begin
        note_valid_r <= '0;
      end else if (epoch_start) begin
        for (int t = 0; t < NUM_TENANTS; t++) begin
          if (part_on_r[t]) begin
            note_valid_r[t] <= 1'b0;
          end
          resume_ok_r[t] <= part_on_r[t] && note_valid_r[t] && (note_last_r[t] >= base_r[t]) &&
              (note_last_r[t] < last_page_r[t]);
        end
      end else if (run_out && !no_clear_r) begin
        note_valid_r[run_out_tenant] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (run_out) begin
      note_last_r[run_out_tenant] <= run_out_hpn;
    end
    if (epoch_start) begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        resume_last_r[t] <= note_last_r[t];
        resume_next_r[t] <= note_last_r[t] + 1'b1;
      end
    end
  end

  // Walk, in two rounds over the enabled partitions. The first round covers each partition from
  // its start page (the resume point, or the partition's start) to its end, the second from the
  // partition's start up to the page below the start page. One word is read per cycle, and
  // picking the next range takes a cycle of its own.
  logic walk_busy_r;
  logic walk_setup_r;
  logic [TENANT_W-1:0] walk_tenant_r;
  logic walk_second_r;
  logic [WORD_W-1:0] walk_word_r;
  logic [WORD_W-1:0] walk_end_r;
  logic [HPN_W-1:0] walk_lo_r;
  logic [HPN_W-1:0] walk_hi_r;
  logic walk_use;
  logic walk_advance;
  logic [HPN_W-1:0] segment_lo;
  logic [HPN_W-1:0] segment_hi;
  logic sweep_busy;
  logic [WORD_W-1:0] sweep_word;
  logic sweep_clear;
  logic rd_issue;
  logic req_valid_r;
  logic rd_valid_r;
  logic [FIFO_COUNT_W-1:0] fifo_count;
  logic fifo_room;

  assign walk_use = part_on_r[walk_tenant_r] && (!walk_second_r || resume_ok_r[walk_tenant_r]);
  assign segment_lo = (!walk_second_r && resume_ok_r[walk_tenant_r]) ?
      resume_next_r[walk_tenant_r] : base_r[walk_tenant_r];
  assign segment_hi = walk_second_r ? resume_last_r[walk_tenant_r] : last_page_r[walk_tenant_r];

  // A word is read only once the INIT or RESTORE sweep has written it
  assign sweep_clear = !i_bits_unknown && (!sweep_busy || (walk_word_r < sweep_word));
  assign rd_issue = walk_busy_r && !walk_setup_r && !i_pause && sweep_clear &&
      ((fifo_count + FIFO_COUNT_W'(req_valid_r) + FIFO_COUNT_W'(rd_valid_r)) <
       FIFO_COUNT_W'(FIFO_DEPTH));
  assign walk_advance = (walk_setup_r && !walk_use) || (rd_issue && (walk_word_r == walk_end_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_busy_r   <= 1'b0;
      walk_setup_r  <= 1'b0;
      walk_tenant_r <= '0;
      walk_second_r <= 1'b0;
      walk_word_r   <= '0;
      walk_end_r    <= '0;
    end else if (epoch_start) begin
      walk_busy_r   <= 1'b1;
      walk_setup_r  <= 1'b1;
      walk_tenant_r <= '0;
      walk_second_r <= 1'b0;
    end else if (walk_busy_r) begin
      if (walk_advance) begin
        walk_setup_r  <= 1'b1;
        walk_tenant_r <= walk_tenant_r + 1'b1;
        if (walk_tenant_r == TENANT_W'(NUM_TENANTS - 1)) begin
          walk_second_r <= 1'b1;
          if (walk_second_r) begin
            walk_busy_r <= 1'b0;
          end
        end
      end else if (walk_setup_r) begin
        walk_setup_r <= 1'b0;
        walk_word_r  <= word_of(segment_lo);
        walk_end_r   <= word_of(segment_hi);
      end else if (rd_issue) begin
        walk_word_r <= walk_word_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (walk_setup_r) begin
      walk_lo_r <= segment_lo;
      walk_hi_r <= segment_hi;
    end
  end

  // Saved access words. A word read twice in one scan (a partition's first or last word shared
  // with another partition, or the word of a resume point) is read from the RAM once, because
  // the read clears it, and its bits are kept here for the second visit.
  logic [SAVES-1:0] save_on;
  logic [SAVES-1:0][WORD_W-1:0] save_word;
  logic [SAVES-1:0] save_match;
  logic [SAVES-1:0] save_filled_r;
  word_bits_t [SAVES-1:0] save_bits_r;
  logic save_hit;
  logic [SAVE_W-1:0] save_hit_idx;

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      save_on[3*t]     = part_on_r[t];
      save_on[3*t+1]   = part_on_r[t];
      save_on[3*t+2]   = part_on_r[t] && resume_ok_r[t];
      save_word[3*t]   = word_of(base_r[t]);
      save_word[3*t+1] = word_of(last_page_r[t]);
      save_word[3*t+2] = word_of(resume_last_r[t]);
    end
    save_hit     = 1'b0;
    save_hit_idx = '0;
    for (int s = SAVES - 1; s >= 0; s--) begin
      save_match[s] = save_on[s] && (save_word[s] == walk_word_r);
      if (save_match[s] && save_filled_r[s]) begin
        save_hit     = 1'b1;
        save_hit_idx = SAVE_W'(s);
      end
    end
  end

  // Read requests. The hot bits are read from these registers, and the access bits register
  // the same request inside their module, so no logic of the walk sits in front of the macros.
  logic [WORD_W-1:0] req_word_r;
  logic [TENANT_W-1:0] req_tenant_r;
  logic [HPN_W-1:0] req_lo_r;
  logic [HPN_W-1:0] req_hi_r;
  logic req_hit_r;
  logic [SAVE_W-1:0] req_hit_idx_r;
  logic [SAVES-1:0] req_fill_r;

  // Read data, with the request's fields
  logic [WORD_W-1:0] rd_word_r;
  logic [TENANT_W-1:0] rd_tenant_r;
  logic [HPN_W-1:0] rd_lo_r;
  logic [HPN_W-1:0] rd_hi_r;
  logic rd_hit_r;
  logic [SAVE_W-1:0] rd_hit_idx_r;
  logic [SAVES-1:0] rd_fill_r;
  word_bits_t rd_access;
  word_bits_t rd_hot;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r   <= 1'b0;
      rd_valid_r    <= 1'b0;
      save_filled_r <= '0;
    end else begin
      req_valid_r <= rd_issue;
      rd_valid_r  <= req_valid_r;
      if (epoch_start) begin
        save_filled_r <= '0;
      end else if (rd_issue) begin
        save_filled_r <= save_filled_r | save_match;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_issue) begin
      req_word_r    <= walk_word_r;
      req_tenant_r  <= walk_tenant_r;
      req_lo_r      <= walk_lo_r;
      req_hi_r      <= walk_hi_r;
      req_hit_r     <= save_hit;
      req_hit_idx_r <= save_hit_idx;
      req_fill_r    <= save_hit ? '0 : save_match;
    end
    if (req_valid_r) begin
      rd_word_r    <= req_word_r;
      rd_tenant_r  <= req_tenant_r;
      rd_lo_r      <= req_lo_r;
      rd_hi_r      <= req_hi_r;
      rd_hit_r     <= req_hit_r;
      rd_hit_idx_r <= req_hit_idx_r;
      rd_fill_r    <= req_fill_r;
    end
    if (rd_valid_r) begin
      for (int s = 0; s < SAVES; s++) begin
        if (rd_fill_r[s]) begin
          save_bits_r[s] <= rd_access;
        end
      end
    end
  end

  imc_migrate_access u_access (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_mark_valid (i_mark_valid),
      .i_mark_region(region_of(i_mark_hpn)),
      .i_rd_en      (rd_issue && !save_hit),
      .i_rd_word    (walk_word_r),
      .o_rd_bits    (rd_access)
  );

  // Hot bits
  logic [SET_LANES-1:0][REGION_W-1:0] set_region;
  logic set_write;
  logic [REGION_W-1:0] set_write_region;
  logic clear_valid;
  logic clear_ready;
  logic [REGION_W-1:0] clear_region;
  logic clear_pending;

  always_comb begin
    for (int lane = 0; lane < SET_LANES; lane++) begin
      set_region[lane] = region_of(i_hot_set_hpn[lane]);
    end
  end

  imc_migrate_hot #(
      .LANES(SET_LANES)
  ) u_hot (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_set_valid       (i_hot_set_valid),
      .i_set_region      (set_region),
      .o_set_ready       (o_hot_set_ready),
      .o_set_write       (set_write),
      .o_set_write_region(set_write_region),
      .i_sweep_start     (i_bits_unknown),
      .i_sweep_ones      (i_bits_restore),
      .o_sweep_busy      (sweep_busy),
      .o_sweep_word      (sweep_word),
      .i_clear_valid     (clear_valid),
      .o_clear_ready     (clear_ready),
      .i_clear_region    (clear_region),
      .o_clear_pending   (clear_pending),
      .i_rd_en           (req_valid_r),
      .i_rd_word         (req_word_r),
      .o_rd_bits         (rd_hot)
  );

  assign o_sweep_busy = sweep_busy || i_bits_unknown;

  // A hot-bit word read in the cycle in which INIT or RESTORE starts takes the sweep's value, as
  // if it were read after the sweep
  logic rd_swept_r;
  logic rd_swept_ones_r;
  word_bits_t rd_hot_word;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_swept_r <= 1'b0;
    end else begin
      rd_swept_r <= req_valid_r && i_bits_unknown;
    end
  end

  always_ff @(posedge i_clk) begin
    rd_swept_ones_r <= i_bits_restore;
  end

  assign rd_hot_word = rd_swept_r ? {REGIONS_PER_WORD{rd_swept_ones_r}} : rd_hot;

  // Words read, waiting for the region stage
  logic head_valid;
  logic head_pop;
  logic [WORD_W-1:0] head_word;
  logic [TENANT_W-1:0] head_tenant;
  logic [HPN_W-1:0] head_lo;
  logic [HPN_W-1:0] head_hi;
  logic head_hit;
  logic [SAVE_W-1:0] head_hit_idx;
  word_bits_t head_access_read;
  word_bits_t head_hot;

  imc_fifo #(
      .WIDTH(WORD_W + TENANT_W + 2 * HPN_W + 1 + SAVE_W + 2 * REGIONS_PER_WORD),
      .DEPTH(FIFO_DEPTH)
  ) u_words (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(rd_valid_r),
      .o_ready(fifo_room),
      .i_data({
        rd_word_r, rd_tenant_r, rd_lo_r, rd_hi_r, rd_hit_r, rd_hit_idx_r, rd_access, rd_hot_word
      }),
      .o_valid(head_valid),
      .i_ready(head_pop),
      .o_data({
        head_word, head_tenant, head_lo, head_hi, head_hit, head_hit_idx, head_access_read, head_hot
      }),
      .o_count(fifo_count)
  );

  // Candidates of the head word: inside the segment, access bit clear, hot bit set
  word_bits_t head_access;
  word_bits_t head_cand;

  always_comb begin
    head_access = head_access_read;
    for (int save = 0; save < SAVES; save++) begin
      if (head_hit && head_hit_idx == SAVE_W'(save)) begin
        head_access = save_bits_r[save];
      end
    end
  end

  always_comb begin
    logic [REGION_IDX_W-1:0] low;
    logic [REGION_IDX_W-1:0] high;
    word_bits_t in_segment;
    low = (head_word == word_of(head_lo)) ? head_lo[PAGE_IDX_W+:REGION_IDX_W] : '0;
    high = (head_word == word_of(head_hi)) ? head_hi[PAGE_IDX_W+:REGION_IDX_W] : '1;
    in_segment = ('1 << low) & ('1 >> (REGION_IDX_W'(REGIONS_PER_WORD - 1) - high));
    if (has_token[head_tenant] && !only_clear_r) begin
      head_cand = in_segment & ~head_access & head_hot;
    end else begin
      head_cand = '0;
    end
  end

  // Region stage: the candidates of one word, taken lowest first
  word_bits_t region_mask_r;
  logic [WORD_W-1:0] region_word_r;
  logic [TENANT_W-1:0] region_tenant_r;
  logic [HPN_W-1:0] region_lo_r;
  logic [HPN_W-1:0] region_hi_r;
  logic region_found;
  logic [REGION_IDX_W-1:0] region_idx;
  logic region_start;
  logic page_busy_r;
  logic [RECORDS-1:0] rec_valid_r;
  logic rec_alloc_r;

  always_comb begin
    region_found = 1'b0;
    region_idx   = '0;
    for (int i = REGIONS_PER_WORD - 1; i >= 0; i--) begin
      if (region_mask_r[i]) begin
        region_found = 1'b1;
        region_idx   = REGION_IDX_W'(i);
      end
    end
    region_found = region_found && has_token[region_tenant_r];
  end

  // A word whose regions are all taken, or whose tenant ran out of tokens, is done
  assign head_pop = head_valid && !region_found;
  assign region_start = region_found && !page_busy_r && !rec_valid_r[rec_alloc_r] && !i_pause;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      region_mask_r <= '0;
    end else if (epoch_start) begin
      region_mask_r <= '0;
    end else if (head_pop) begin
      region_mask_r <= head_cand;
    end else if (region_start) begin
      region_mask_r[region_idx] <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (head_pop) begin
      region_word_r   <= head_word;
      region_tenant_r <= head_tenant;
      region_lo_r     <= head_lo;
      region_hi_r     <= head_hi;
    end
  end

  // Page stage: pages 0 to 63 of the region, a lookup slot for each one inside the segment while
  // the tenant has a token. The stage holds while paused, so the scan stops before its next
  // lookup.
  logic [HPN_W-1:0] page_hpn_r;
  logic [TENANT_W-1:0] page_tenant_r;
  logic [HPN_W-1:0] page_lo_r;
  logic [HPN_W-1:0] page_hi_r;
  logic page_rec_r;
  logic page_wanted;
  logic page_next;
  logic page_load;
  logic page_skip;
  logic page_end;

  logic [SCAN_SLOTS-1:0] slot_busy_r;
  logic [SLOT_W-1:0] slot_alloc_r;
  logic out_valid_r;
  logic out_take;

  assign page_wanted = (page_hpn_r >= page_lo_r) && (page_hpn_r <= page_hi_r) &&
      has_token[page_tenant_r];
  assign page_next = page_busy_r && !i_pause &&
      (!page_wanted || (!slot_busy_r[slot_alloc_r] && (!out_valid_r || out_take)));
  assign page_load = page_next && page_wanted;
  assign page_skip = page_next && !page_wanted;
  assign page_end = page_next && (page_hpn_r[PAGE_IDX_W-1:0] == '1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      page_busy_r <= 1'b0;
    end else if (region_start) begin
      page_busy_r <= 1'b1;
    end else if (page_end) begin
      page_busy_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (region_start) begin
      page_hpn_r    <= {region_word_r, region_idx, PAGE_IDX_W'(0)};
      page_tenant_r <= region_tenant_r;
      page_lo_r     <= region_lo_r;
      page_hi_r     <= region_hi_r;
      page_rec_r    <= rec_alloc_r;
    end else if (page_next) begin
      page_hpn_r <= page_hpn_r + 1'b1;
    end
  end

  // Lookup slots, used in a ring, and the output register
  logic [SCAN_SLOTS-1:0] slot_sent_r;
  logic [SCAN_SLOTS-1:0] slot_answered_r;
  logic [SCAN_SLOTS-1:0] slot_hot_r;
  logic [SCAN_SLOTS-1:0] slot_err_r;
  logic [SCAN_SLOTS-1:0] slot_rec_r;
  logic [SCAN_SLOTS-1:0][HPN_W-1:0] slot_hpn_r;
  logic [SCAN_SLOTS-1:0][TENANT_W-1:0] slot_tenant_r;
  logic [SLOT_W-1:0] slot_retire_r;
  logic [SLOT_W-1:0] out_slot_r;
  logic [HPN_W-1:0] out_hpn_r;
  logic [TENANT_W-1:0] out_tenant_r;
  logic [SLOT_W-1:0] answer_slot;
  logic retire;
  logic retire_demote;
  logic retire_short;
  logic [TENANT_W-1:0] retire_tenant;
  logic demote_valid_r;
  demote_req_t demote_r;

  assign out_take = out_valid_r && i_lookup_ready;
  assign answer_slot = i_entry.job[SLOT_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else if (page_load) begin
      out_valid_r <= 1'b1;
    end else if (out_take) begin
      out_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (page_load) begin
      out_slot_r   <= slot_alloc_r;
      out_hpn_r    <= page_hpn_r;
      out_tenant_r <= page_tenant_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_busy_r     <= '0;
      slot_sent_r     <= '0;
      slot_answered_r <= '0;
      slot_alloc_r    <= '0;
      slot_retire_r   <= '0;
    end else begin
      if (retire) begin
        slot_busy_r[slot_retire_r] <= 1'b0;
        slot_retire_r <= slot_retire_r + 1'b1;
      end
      if (page_load) begin
        slot_busy_r[slot_alloc_r]     <= 1'b1;
        slot_sent_r[slot_alloc_r]     <= 1'b0;
        slot_answered_r[slot_alloc_r] <= 1'b0;
        slot_alloc_r                  <= slot_alloc_r + 1'b1;
      end
      if (out_take) begin
        slot_sent_r[out_slot_r] <= 1'b1;
      end
      if (i_entry_valid) begin
        slot_answered_r[answer_slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (page_load) begin
      slot_hpn_r[slot_alloc_r]    <= page_hpn_r;
      slot_tenant_r[slot_alloc_r] <= page_tenant_r;
      slot_rec_r[slot_alloc_r]    <= page_rec_r;
    end
    if (i_entry_valid) begin
      slot_hot_r[answer_slot] <= (i_entry.entry.ptype == PAGE_HOT);
      slot_err_r[answer_slot] <= i_entry.err;
    end
  end

  // Retire, oldest slot first, so demotions and tokens go in page order. Retires go on while
  // paused as far as the demotion queue takes them.
  assign retire_tenant = slot_tenant_r[slot_retire_r];
  assign retire_demote = !slot_err_r[slot_retire_r] && slot_hot_r[slot_retire_r] &&
      has_token[retire_tenant];
  assign retire_short = slot_err_r[slot_retire_r] ||
      (slot_hot_r[slot_retire_r] && !has_token[retire_tenant]);
  assign retire = slot_busy_r[slot_retire_r] && slot_answered_r[slot_retire_r] &&
      (!retire_demote || !demote_valid_r || i_demote_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      demote_valid_r <= 1'b0;
    end else if (retire && retire_demote) begin
      demote_valid_r <= 1'b1;
    end else if (i_demote_ready) begin
      demote_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (retire && retire_demote) begin
      demote_r.tenant <= retire_tenant;
      demote_r.hpn    <= slot_hpn_r[slot_retire_r];
    end
  end

  always_comb begin
    token_take = '0;
    if (retire && retire_demote) begin
      token_take[retire_tenant] = 1'b1;
    end
  end

  assign run_out = retire && retire_demote && (tokens_r[retire_tenant] == TOKEN_W'(1));
  assign run_out_tenant = retire_tenant;
  assign run_out_hpn = slot_hpn_r[slot_retire_r];

  // Region records, used in turn. A record is kept when a set of its region arrives or is
  // written, and incomplete when a page was skipped, failed or found no token. The last one to
  // finish decides the clear, with the sets of that very cycle taken in.
  logic [RECORDS-1:0][REGION_W-1:0] rec_region_r;
  logic [RECORDS-1:0] rec_kept_r;
  logic [RECORDS-1:0] rec_short_r;
  logic [RECORDS-1:0] rec_done_r;
  logic [RECORDS-1:0][SLOT_W:0] rec_count_r;
  logic [RECORDS-1:0] rec_set_hit;
  logic start_set_hit;
  logic rec_head_r;
  logic rec_ready;
  logic rec_clear;
  logic rec_free;

  always_comb begin
    for (int r = 0; r < RECORDS; r++) begin
      rec_set_hit[r] = set_write && (set_write_region == rec_region_r[r]);
      for (int lane = 0; lane < SET_LANES; lane++) begin
        if (i_hot_set_valid[lane] && (set_region[lane] == rec_region_r[r])) begin
          rec_set_hit[r] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    start_set_hit = set_write && (set_write_region == {region_word_r, region_idx});
    for (int lane = 0; lane < SET_LANES; lane++) begin
      if (i_hot_set_valid[lane] && (set_region[lane] == {region_word_r, region_idx})) begin
        start_set_hit = 1'b1;
      end
    end
  end

  assign rec_ready = rec_valid_r[rec_head_r] && rec_done_r[rec_head_r] &&
      (rec_count_r[rec_head_r] == '0);
  assign rec_clear = rec_ready && !rec_kept_r[rec_head_r] && !rec_short_r[rec_head_r] &&
      !rec_set_hit[rec_head_r] && !no_clear_r;
  assign rec_free = rec_ready && (!rec_clear || clear_ready);
  assign clear_valid = rec_clear;
  assign clear_region = rec_region_r[rec_head_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_valid_r <= '0;
      rec_alloc_r <= 1'b0;
      rec_head_r  <= 1'b0;
      rec_kept_r  <= '0;
      rec_short_r <= '0;
      rec_done_r  <= '0;
      rec_count_r <= '0;
    end else begin
      for (int r = 0; r < RECORDS; r++) begin
        if (rec_set_hit[r]) begin
          rec_kept_r[r] <= 1'b1;
        end
        rec_count_r[r] <= rec_count_r[r] +
            (SLOT_W + 1)'(page_load && page_rec_r == 1'(r)) -
            (SLOT_W + 1)'(retire && slot_rec_r[slot_retire_r] == 1'(r));
      end
      if (page_skip) begin
        rec_short_r[page_rec_r] <= 1'b1;
      end
      if (retire && retire_short) begin
        rec_short_r[slot_rec_r[slot_retire_r]] <= 1'b1;
      end
      if (page_end) begin
        rec_done_r[page_rec_r] <= 1'b1;
      end
      if (rec_free) begin
        rec_valid_r[rec_head_r] <= 1'b0;
        rec_head_r <= !rec_head_r;
      end
      if (region_start) begin
        rec_valid_r[rec_alloc_r] <= 1'b1;
        rec_kept_r[rec_alloc_r] <= start_set_hit;
        rec_short_r[rec_alloc_r] <= 1'b0;
        rec_done_r[rec_alloc_r] <= 1'b0;
        rec_alloc_r <= !rec_alloc_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (region_start) begin
      rec_region_r[rec_alloc_r] <= {region_word_r, region_idx};
    end
  end

  // Outputs
  assign o_lookup_valid = out_valid_r;
  assign o_lookup.job = LOOKUP_ID_SCAN_BASE | LOOKUP_ID_W'(out_slot_r);
  assign o_lookup.noalloc = 1'b1;
  assign o_lookup.tenant = out_tenant_r;
  assign o_lookup.hpn = out_hpn_r;
  assign o_demote_valid = demote_valid_r;
  assign o_demote = demote_r;

  // End of the scan. A clear may still wait in the hot bits' register.
  assign scan_end = scan_busy_r && !walk_busy_r && !req_valid_r && !rd_valid_r && !head_valid &&
      !region_found &&
      !page_busy_r && (slot_busy_r == '0) && !out_valid_r && (rec_valid_r == '0) &&
      !demote_valid_r;

  // Idle: no lookup in the output register or waiting for its answer, and unless paused no scan
  // running. A slot whose answer is in may wait behind a full demotion queue until RESUME.
  assign o_idle = !out_valid_r && ((slot_busy_r & slot_sent_r & ~slot_answered_r) == '0) &&
      (!scan_busy_r || i_pause);

  // Marks and sets name a region, and the answer is used for its type and error only
  logic unused_page_bits;
  assign unused_page_bits = ^{i_mark_hpn[PAGE_IDX_W-1:0], clear_pending};

  logic unused_entry;
  assign unused_entry = ^{i_entry.job[LOOKUP_ID_W-1:SLOT_W], i_entry.hit, i_entry.entry.owner,
                          i_entry.entry.zero_map, i_entry.entry.layout,
                          i_entry.entry.reserved, i_entry.entry.reserved_low};

  // Assertions
  a_lookup_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_lookup_valid && !i_lookup_ready |=> o_lookup_valid && $stable(
      o_lookup
  ));
  a_demote_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_demote_valid && !i_demote_ready |=> o_demote_valid && $stable(
      o_demote
  ));
  a_answer_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_entry_valid |-> slot_busy_r[answer_slot] && slot_sent_r[answer_slot] &&
        !slot_answered_r[answer_slot]);
  a_answer_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_entry_valid |-> i_entry.job[LOOKUP_ID_W-1]);
  a_lookup_in_scan :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lookup_valid |-> scan_busy_r);
  a_word_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_valid_r |-> fifo_room);
  a_busy_from_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) epoch_start |-> o_scan_busy);
  a_no_start_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) epoch_start |-> !scan_busy_r);
  a_record_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    page_load |-> rec_valid_r[page_rec_r] && !rec_done_r[page_rec_r]);

endmodule
