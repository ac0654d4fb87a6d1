// Epoch scanner. An epoch starts on the timer or on the command, refills every tenant's tokens
// and walks the access-bit words that overlap an enabled partition, one read per cycle, each
// read clearing its word. For every region whose bit was clear the pages inside a partition are
// looked up without allocation, and each HOT page is queued for demotion while its tenant has a
// token. Answers carry no page number, so one lookup is in flight at a time.
module imc_migrate_scan
  import imc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic             i_mark_valid,
    input logic [HPN_W-1:0] i_mark_hpn,

    input logic [31:0] i_epoch_cycles,
    input logic        i_epoch_cmd,
    input logic        i_bits_unknown,
    input logic        i_pause,

    input logic [NUM_TENANTS-1:0]            i_tenant_en,
    input logic [NUM_TENANTS-1:0][HPN_W-1:0] i_part_base,
    input logic [NUM_TENANTS-1:0][HPN_W-1:0] i_part_limit,

    input  logic [NUM_TENANTS-1:0][15:0] i_demote_tokens,
    output logic [NUM_TENANTS-1:0][15:0] o_tokens_left,

    output logic o_epoch_started,
    output logic o_epoch_skipped,
    output logic o_scan_busy,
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

  typedef logic [REGIONS_PER_WORD-1:0] word_bits_t;

  // Partition bounds, registered from the configuration
  logic [NUM_TENANTS-1:0] part_on_r;
  logic [NUM_TENANTS-1:0][HPN_W-1:0] base_r;
  logic [NUM_TENANTS-1:0][HPN_W-1:0] limit_r;
  logic [NUM_TENANTS-1:0][REGION_W-1:0] first_region_r;
  logic [NUM_TENANTS-1:0][REGION_W-1:0] last_region_r;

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
      limit_r[t] <= i_part_limit[t];
      first_region_r[t] <= i_part_base[t][HPN_W-1:PAGE_IDX_W];
      last_region_r[t] <= i_part_limit[t][HPN_W-1:PAGE_IDX_W] -
          REGION_W'(i_part_limit[t][PAGE_IDX_W-1:0] == '0);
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
      o_epoch_started <= 1'b0;
      o_epoch_skipped <= 1'b0;
    end else begin
      o_epoch_started <= epoch_start;
      o_epoch_skipped <= epoch_skip;
      if (epoch_start) begin
        scan_busy_r  <= 1'b1;
        only_clear_r <= unknown_r || i_bits_unknown;
        unknown_r    <= 1'b0;
      end else begin
        if (scan_end) begin
          scan_busy_r <= 1'b0;
        end
        if (i_bits_unknown) begin
          unknown_r <= 1'b1;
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

  assign o_tokens_left = tokens_r;
  assign o_scan_busy   = scan_busy_r;

  // Word walk. The pointer steps one word per read while it lies inside a partition's words, and
  // jumps to the next partition's first word in a cycle of its own, so no add follows the compare.
  logic search_r;
  logic [WORD_W:0] search_word_r;
  logic word_in_part;
  logic jump_found;
  logic [WORD_W-1:0] jump_word;
  logic cand_valid_r;
  logic [WORD_W-1:0] cand_word_r;
  logic cand_load;
  logic rd_issue;
  logic rd_valid_r;
  logic [WORD_W-1:0] rd_word_r;
  logic [FIFO_COUNT_W-1:0] fifo_count;
  logic fifo_room;

  always_comb begin
    word_in_part = 1'b0;
    jump_found = 1'b0;
    jump_word  = '1;
    for (int t = 0; t < NUM_TENANTS; t++) begin
      logic [WORD_W:0] first_word;
      logic [WORD_W:0] last_word;
      first_word = {1'b0, first_region_r[t][REGION_W-1:REGION_IDX_W]};
      last_word  = {1'b0, last_region_r[t][REGION_W-1:REGION_IDX_W]};
      if (part_on_r[t] && (search_word_r >= first_word) && (search_word_r <= last_word)) begin
        word_in_part = 1'b1;
      end
      if (part_on_r[t] && (search_word_r < first_word)) begin
        jump_found = 1'b1;
        if (first_word[WORD_W-1:0] < jump_word) begin
          jump_word = first_word[WORD_W-1:0];
        end
      end
    end
  end

  assign rd_issue = cand_valid_r && !i_pause &&
      ((fifo_count + FIFO_COUNT_W'(rd_valid_r)) < FIFO_COUNT_W'(FIFO_DEPTH));
  assign cand_load = search_r && word_in_part && (!cand_valid_r || rd_issue);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      search_r      <= 1'b0;
      search_word_r <= '0;
      cand_valid_r  <= 1'b0;
      cand_word_r   <= '0;
      rd_valid_r    <= 1'b0;
      rd_word_r     <= '0;
    end else begin
      rd_valid_r <= rd_issue;
      if (rd_issue) begin
        rd_word_r <= cand_word_r;
      end
      if (epoch_start) begin
        search_r      <= 1'b1;
        search_word_r <= '0;
        cand_valid_r  <= 1'b0;
      end else begin
        if (cand_load) begin
          cand_valid_r  <= 1'b1;
          cand_word_r   <= search_word_r[WORD_W-1:0];
          search_word_r <= search_word_r + 1'b1;
        end else if (rd_issue) begin
          cand_valid_r <= 1'b0;
        end
        if (search_r && !word_in_part) begin
          if (jump_found) begin
            search_word_r <= {1'b0, jump_word};
          end else begin
            search_r <= 1'b0;
          end
        end
      end
    end
  end

  // Access bits
  word_bits_t rd_bits;

  imc_migrate_access u_access (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_mark_valid (i_mark_valid),
      .i_mark_region(i_mark_hpn[HPN_W-1:PAGE_IDX_W]),
      .i_rd_en      (rd_issue),
      .i_rd_word    (cand_word_r),
      .o_rd_bits    (rd_bits)
  );

  // Words read, waiting for the region stage
  logic head_valid;
  logic head_pop;
  logic [WORD_W-1:0] head_word;
  word_bits_t head_bits;

  imc_fifo #(
      .WIDTH(WORD_W + REGIONS_PER_WORD),
      .DEPTH(FIFO_DEPTH)
  ) u_words (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(rd_valid_r),
      .o_ready(fifo_room),
      .i_data ({rd_word_r, rd_bits}),
      .o_valid(head_valid),
      .i_ready(head_pop),
      .o_data ({head_word, head_bits}),
      .o_count(fifo_count)
  );

  // Regions of the head word per tenant: inside the partition and clear
  logic [NUM_TENANTS-1:0][REGIONS_PER_WORD-1:0] head_clear;

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      logic [WORD_W-1:0] first_word;
      logic [WORD_W-1:0] last_word;
      logic [REGION_IDX_W-1:0] low;
      logic [REGION_IDX_W-1:0] high;
      word_bits_t in_part;
      first_word = first_region_r[t][REGION_W-1:REGION_IDX_W];
      last_word = last_region_r[t][REGION_W-1:REGION_IDX_W];
      low = (head_word == first_word) ? first_region_r[t][REGION_IDX_W-1:0] : '0;
      high = (head_word == last_word) ? last_region_r[t][REGION_IDX_W-1:0] : '1;
      in_part = ('1 << low) & ('1 >> (REGION_IDX_W'(REGIONS_PER_WORD - 1) - high));
      if (part_on_r[t] && has_token[t] && (head_word >= first_word) && (head_word <= last_word) &&
          !only_clear_r) begin
        head_clear[t] = in_part & ~head_bits;
      end else begin
        head_clear[t] = '0;
      end
    end
  end

  // Region stage: the clear regions of one word, taken lowest first
  logic [NUM_TENANTS-1:0][REGIONS_PER_WORD-1:0] region_mask_r;
  logic [WORD_W-1:0] region_word_r;
  word_bits_t region_open;
  logic region_found;
  logic [REGION_IDX_W-1:0] region_idx;
  logic region_start;
  logic page_busy_r;

  always_comb begin
    region_open = '0;
    for (int t = 0; t < NUM_TENANTS; t++) begin
      if (has_token[t]) begin
        region_open = region_open | region_mask_r[t];
      end
    end
    region_found = 1'b0;
    region_idx   = '0;
    for (int i = REGIONS_PER_WORD - 1; i >= 0; i--) begin
      if (region_open[i]) begin
        region_found = 1'b1;
        region_idx   = REGION_IDX_W'(i);
      end
    end
  end

  // A word whose regions are all taken, or whose tenants ran out of tokens, is done
  assign head_pop = head_valid && !region_found;
  assign region_start = region_found && !page_busy_r && !i_pause;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      region_mask_r <= '0;
      region_word_r <= '0;
    end else if (epoch_start) begin
      region_mask_r <= '0;
    end else if (head_pop) begin
      region_mask_r <= head_clear;
      region_word_r <= head_word;
    end else if (region_start) begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        region_mask_r[t][region_idx] <= 1'b0;
      end
    end
  end

  // Page stage: every page of the region, a lookup for each one inside a partition whose tenant
  // has a token. The stage holds while paused, so the scan stops before its next lookup.
  logic [HPN_W-1:0] page_hpn_r;
  logic [NUM_TENANTS-1:0] page_inside;
  logic page_found;
  logic [TENANT_W-1:0] page_tenant;
  logic page_wanted;
  logic page_next;
  logic lookup_free;
  logic lookup_load;

  logic lookup_valid_r;
  logic lookup_wait_r;
  logic [TENANT_W-1:0] lookup_tenant_r;
  logic [HPN_W-1:0] lookup_hpn_r;
  logic demote_valid_r;
  demote_req_t demote_r;

  always_comb begin
    page_found  = 1'b0;
    page_tenant = '0;
    for (int t = 0; t < NUM_TENANTS; t++) begin
      page_inside[t] = part_on_r[t] && (page_hpn_r >= base_r[t]) && (page_hpn_r < limit_r[t]);
      if (page_inside[t]) begin
        page_found  = 1'b1;
        page_tenant = TENANT_W'(t);
      end
    end
  end

  assign page_wanted = page_found && has_token[page_tenant];
  assign lookup_free = !lookup_valid_r && !lookup_wait_r && !demote_valid_r;
  assign page_next   = page_busy_r && !i_pause && (!page_wanted || lookup_free);
  assign lookup_load = page_next && page_wanted;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      page_busy_r <= 1'b0;
      page_hpn_r  <= '0;
    end else if (region_start) begin
      page_busy_r <= 1'b1;
      page_hpn_r  <= {region_word_r, region_idx, PAGE_IDX_W'(0)};
    end else if (page_next) begin
      page_hpn_r <= page_hpn_r + 1'b1;
      if (page_hpn_r[PAGE_IDX_W-1:0] == '1) begin
        page_busy_r <= 1'b0;
      end
    end
  end

  // Lookup and its answer
  logic answer_hot;

  assign answer_hot = i_entry_valid && !i_entry.err && (i_entry.entry.ptype == PAGE_HOT) &&
      has_token[lookup_tenant_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lookup_valid_r  <= 1'b0;
      lookup_wait_r   <= 1'b0;
      lookup_tenant_r <= '0;
      lookup_hpn_r    <= '0;
      demote_valid_r  <= 1'b0;
      demote_r        <= '0;
    end else begin
      if (lookup_load) begin
        lookup_valid_r  <= 1'b1;
        lookup_tenant_r <= page_tenant;
        lookup_hpn_r    <= page_hpn_r;
      end else if (lookup_valid_r && i_lookup_ready) begin
        lookup_valid_r <= 1'b0;
        lookup_wait_r  <= 1'b1;
      end
      if (i_entry_valid) begin
        lookup_wait_r <= 1'b0;
      end
      if (answer_hot) begin
        demote_valid_r  <= 1'b1;
        demote_r.tenant <= lookup_tenant_r;
        demote_r.hpn    <= lookup_hpn_r;
      end else if (i_demote_ready) begin
        demote_valid_r <= 1'b0;
      end
    end
  end

  always_comb begin
    token_take = '0;
    if (answer_hot) begin
      token_take[lookup_tenant_r] = 1'b1;
    end
  end

  assign o_lookup_valid = lookup_valid_r;
  assign o_lookup.job = LOOKUP_ID_SCAN;
  assign o_lookup.noalloc = 1'b1;
  assign o_lookup.tenant = lookup_tenant_r;
  assign o_lookup.hpn = lookup_hpn_r;
  assign o_demote_valid = demote_valid_r;
  assign o_demote = demote_r;

  // End of the scan
  assign scan_end = scan_busy_r && !search_r && !cand_valid_r && !rd_valid_r && !head_valid &&
      !region_found && !page_busy_r && !lookup_valid_r && !lookup_wait_r && !demote_valid_r;

  assign o_idle = !lookup_valid_r && !lookup_wait_r && (!scan_busy_r || i_pause);

  // Marks name a region, and the answer is used for its type and error only
  logic unused_mark_page;
  assign unused_mark_page = ^i_mark_hpn[PAGE_IDX_W-1:0];

  logic unused_entry;
  assign unused_entry = ^{i_entry.job, i_entry.hit, i_entry.entry.owner,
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_entry_valid |-> lookup_wait_r);
  a_answer_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_entry_valid |-> i_entry.job == LOOKUP_ID_SCAN);
  a_lookup_in_scan :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lookup_valid |-> scan_busy_r);
  a_token_left :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    lookup_valid_r |-> has_token[lookup_tenant_r]);
  a_word_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_valid_r |-> fifo_room);
  a_no_start_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) epoch_start |-> !scan_busy_r);

endmodule
