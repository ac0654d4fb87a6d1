// Unit testbench of the cold codec
module tb_cold;
  import imc_cold_pkg::*;

  localparam int MAX_BLOCKS = 2048;
  localparam int MAX_CASES = 4096;
  localparam int MAX_WORDS = 32768;
  localparam int WATCHDOG = 20000;
  localparam int STRESS = 30;
  localparam int MAX_TAKEN = STORED_WORDS + BLOCK_WORDS;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // DUT
  logic cmp_start = 1'b0;
  logic dec_start = 1'b0;
  logic [NUM_LANES-1:0] cmp_in_valid;
  logic [NUM_LANES-1:0] cmp_in_ready;
  logic [NUM_LANES-1:0][WORD_W-1:0] cmp_in_data;
  logic [NUM_LANES-1:0] cmp_out_valid;
  logic [NUM_LANES-1:0] cmp_out_ready;
  logic [NUM_LANES-1:0][WORD_W-1:0] cmp_out_data;
  logic [NUM_LANES-1:0][WORD_IDX_W-1:0] cmp_out_index;
  logic [NUM_LANES-1:0] cmp_done;
  logic [NUM_LANES-1:0][LEN_W-1:0] cmp_len;
  logic [NUM_LANES-1:0] cmp_raw;
  logic [NUM_LANES-1:0] cmp_zero;
  logic [NUM_LANES-1:0][LEN_W-1:0] dec_len;
  logic [NUM_LANES-1:0] dec_in_valid;
  logic [NUM_LANES-1:0] dec_in_ready;
  logic [NUM_LANES-1:0][WORD_W-1:0] dec_in_data;
  logic [NUM_LANES-1:0] dec_out_valid;
  logic [NUM_LANES-1:0] dec_out_ready;
  logic [NUM_LANES-1:0][WORD_W-1:0] dec_out_data;
  logic [NUM_LANES-1:0][WORD_IDX_W-1:0] dec_out_index;
  logic [NUM_LANES-1:0] dec_done;
  logic [NUM_LANES-1:0] dec_error;

  // Lane drives, one process each
  logic cmp_in_valid_l[NUM_LANES];
  logic [WORD_W-1:0] cmp_in_data_l[NUM_LANES];
  logic cmp_out_ready_l[NUM_LANES];
  logic [LEN_W-1:0] dec_len_l[NUM_LANES];
  logic dec_in_valid_l[NUM_LANES];
  logic [WORD_W-1:0] dec_in_data_l[NUM_LANES];
  logic dec_out_ready_l[NUM_LANES];

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_drive
    assign cmp_in_valid[lane]  = cmp_in_valid_l[lane];
    assign cmp_in_data[lane]   = cmp_in_data_l[lane];
    assign cmp_out_ready[lane] = cmp_out_ready_l[lane];
    assign dec_len[lane]       = dec_len_l[lane];
    assign dec_in_valid[lane]  = dec_in_valid_l[lane];
    assign dec_in_data[lane]   = dec_in_data_l[lane];
    assign dec_out_ready[lane] = dec_out_ready_l[lane];
  end

  imc_cold u_dut (
    .i_clk          (clk),
    .i_rst_n        (rst_n),
    .i_cmp_start    (cmp_start),
    .i_cmp_in_valid (cmp_in_valid),
    .o_cmp_in_ready (cmp_in_ready),
    .i_cmp_in_data  (cmp_in_data),
    .o_cmp_out_valid(cmp_out_valid),
    .i_cmp_out_ready(cmp_out_ready),
    .o_cmp_out_data (cmp_out_data),
    .o_cmp_out_index(cmp_out_index),
    .o_cmp_done     (cmp_done),
    .o_cmp_len      (cmp_len),
    .o_cmp_raw      (cmp_raw),
    .o_cmp_zero     (cmp_zero),
    .i_dec_start    (dec_start),
    .i_dec_len      (dec_len),
    .i_dec_in_valid (dec_in_valid),
    .o_dec_in_ready (dec_in_ready),
    .i_dec_in_data  (dec_in_data),
    .o_dec_out_valid(dec_out_valid),
    .i_dec_out_ready(dec_out_ready),
    .o_dec_out_data (dec_out_data),
    .o_dec_out_index(dec_out_index),
    .o_dec_done     (dec_done),
    .o_dec_error    (dec_error)
  );

  // Vectors
  logic [WORD_W-1:0] cmp_lines[MAX_BLOCKS*BLOCK_WORDS];
  logic [WORD_W-1:0] dec_words[MAX_WORDS];
  logic [WORD_W-1:0] dec_expect[MAX_CASES*BLOCK_WORDS];
  int dec_case_len[MAX_CASES];
  int dec_case_count[MAX_CASES];
  int dec_case_base[MAX_CASES];
  int dec_case_error[MAX_CASES];
  int block_count;
  int case_count;
  int vector_cases;
  int word_total;
  string vec_dir;

  // Compressor results of the first pass
  int res_len[MAX_BLOCKS];
  int res_raw[MAX_BLOCKS];
  int res_zero[MAX_BLOCKS];
  int res_count[MAX_BLOCKS];
  int res_early[MAX_BLOCKS];
  logic [WORD_W-1:0] res_early_words[MAX_BLOCKS*STORED_WORDS];
  logic [WORD_W-1:0] res_words[MAX_BLOCKS*BLOCK_WORDS];

  int block_lines_taken[MAX_BLOCKS];
  int block_first_cycle[MAX_BLOCKS];
  int block_done_cycle[MAX_BLOCKS];

  // Words taken per lane. These stay out of the collect task because Verilator shared the
  // task's automatic arrays between the forked lanes.
  logic [WORD_W-1:0] cmp_taken_data[NUM_LANES][MAX_TAKEN];
  int cmp_taken_index[NUM_LANES][MAX_TAKEN];
  logic [WORD_W-1:0] cmp_words[NUM_LANES][BLOCK_WORDS];
  int dec_words_taken[NUM_LANES];
  int failures = 0;
  bit abort = 1'b0;
  int rate_file;

  function automatic void fail(input string message);
    failures++;
    $error("%s", message);
  endfunction

  task automatic load_vectors();
    int file;
    int count;
    int length;
    int words;
    int base;
    int error;
    file = $fopen({vec_dir, "/counts.txt"}, "r");
    if (file == 0) $fatal(1, "no vectors in %s", vec_dir);
    count = $fscanf(file, "%d %d\n", block_count, case_count);
    $fclose(file);
    if (count != 2) $fatal(1, "counts.txt unparsed");
    $readmemh({vec_dir, "/cmp_in.hex"}, cmp_lines, 0, block_count * BLOCK_WORDS - 1);
    word_total = 0;
    if (case_count > 0) begin
      file = $fopen({vec_dir, "/dec_meta.txt"}, "r");
      for (int index = 0; index < case_count; index++) begin
        count = $fscanf(file, "%d %d %d %d\n", length, words, base, error);
        if (count != 4) $fatal(1, "dec_meta.txt line %0d unparsed", index);
        dec_case_len[index]   = length;
        dec_case_count[index] = words;
        dec_case_base[index]  = base;
        dec_case_error[index] = error;
        word_total            = base + words;
      end
      $fclose(file);
      $readmemh({vec_dir, "/dec_in.hex"}, dec_words, 0, (word_total > 0 ? word_total : 1) - 1);
      $readmemh({vec_dir, "/dec_exp.hex"}, dec_expect, 0, case_count * BLOCK_WORDS - 1);
    end
    vector_cases = case_count;
  endtask

  // Compressor lane: input lines with random idle cycles
  task automatic cmp_feed(input int lane, input int block, input int stall);
    int line = 0;
    int begin_cycle = cycle;
    bit valid = 1'b0;
    block_lines_taken[block] = 0;
    while ((line < BLOCK_WORDS) && !abort) begin
      if (cycle - begin_cycle > WATCHDOG) begin
        fail($sformatf("watchdog: compressor lane %0d input, block %0d", lane, block));
        $fatal(1, "cycle watchdog");
      end
      if (!valid && ($urandom_range(99) >= stall)) valid = 1'b1;
      cmp_in_valid_l[lane] <= valid;
      cmp_in_data_l[lane]  <= cmp_lines[block*BLOCK_WORDS+line];
      @(posedge clk);
      if (valid && cmp_in_ready[lane]) begin
        if (line == 0) block_first_cycle[block] = cycle;
        line++;
        block_lines_taken[block] = line;
        valid = 1'b0;
      end
    end
    cmp_in_valid_l[lane] <= 1'b0;
  endtask

  // Compressor lane: stored image out, checked against the flags and the input. The image
  // is the last word taken per index. A compressed block sends indices 0 to n-1 once each,
  // and a raw block may send up to 8 stream words before its 16 lines.
  task automatic cmp_collect(input int lane, input int block, input int stall, input bit first);
    int count = 0;
    int begin_cycle = cycle;
    int expect_words;
    int early;
    bit done = 1'b0;
    while (!done && !abort) begin
      cmp_out_ready_l[lane] <= ($urandom_range(99) >= stall);
      @(posedge clk);
      if (cmp_out_valid[lane] && cmp_out_ready_l[lane]) begin
        if (count >= MAX_TAKEN) begin
          fail($sformatf("block %0d: more than %0d words", block, MAX_TAKEN));
        end else begin
          cmp_taken_data[lane][count]  = cmp_out_data[lane];
          cmp_taken_index[lane][count] = int'(cmp_out_index[lane]);
        end
        count++;
      end
      if (cmp_done[lane]) begin
        done = 1'b1;
        block_done_cycle[block] = cycle;
        if (cmp_zero[lane]) expect_words = 0;
        else if (cmp_raw[lane]) expect_words = BLOCK_WORDS;
        else expect_words = (int'(cmp_len[lane]) + WORD_BYTES - 1) / WORD_BYTES;
        early = count - expect_words;
        if ((early < 0) || (count > MAX_TAKEN) || (early > 0 && !cmp_raw[lane])
            || (early > STORED_WORDS))
          fail($sformatf(
               "block %0d: %0d words for len %0d raw %0d zero %0d",
               block,
               count,
               cmp_len[lane],
               cmp_raw[lane],
               cmp_zero[lane]
               ));
        else begin
          for (int index = 0; index < early; index++) begin
            if (cmp_taken_index[lane][index] != index)
              fail($sformatf(
                   "block %0d: stream word %0d has index %0d",
                   block,
                   index,
                   cmp_taken_index[lane][index]
                   ));
          end
          for (int index = 0; index < expect_words; index++) begin
            if (cmp_taken_index[lane][early+index] != index)
              fail($sformatf(
                   "block %0d: word index %0d, expected %0d",
                   block,
                   cmp_taken_index[lane][early+index],
                   index
                   ));
            cmp_words[lane][index] = cmp_taken_data[lane][early+index];
          end
        end
        if (block_lines_taken[block] != BLOCK_WORDS)
          fail($sformatf("block %0d: done after %0d lines", block, block_lines_taken[block]));
        if (cmp_raw[lane] != (int'(cmp_len[lane]) > STORED_MAX) && !cmp_zero[lane])
          fail($sformatf("block %0d: raw flag does not match len %0d", block, cmp_len[lane]));
        if (cmp_raw[lane] && (early >= 0) && (count <= MAX_TAKEN)) begin
          for (int line = 0; line < BLOCK_WORDS; line++) begin
            if (cmp_words[lane][line] !== cmp_lines[block*BLOCK_WORDS+line])
              fail($sformatf("block %0d: raw line %0d differs", block, line));
          end
        end
        if (count > MAX_TAKEN) count = MAX_TAKEN;
        if (early < 0) early = 0;
        count -= early;
        if (first) begin
          res_len[block]   = int'(cmp_len[lane]);
          res_raw[block]   = int'(cmp_raw[lane]);
          res_zero[block]  = int'(cmp_zero[lane]);
          res_count[block] = count;
          res_early[block] = early;
          for (int index = 0; index < count && index < BLOCK_WORDS; index++) begin
            res_words[block*BLOCK_WORDS+index] = cmp_words[lane][index];
          end
          for (int index = 0; index < early; index++) begin
            res_early_words[block*STORED_WORDS+index] = cmp_taken_data[lane][index];
          end
        end else begin
          if ((res_len[block] != cmp_len[lane]) || (res_raw[block] != cmp_raw[lane])
              || (res_zero[block] != cmp_zero[lane]) || (res_count[block] != count))
            fail($sformatf("block %0d: result differs between passes", block));
          for (int index = 0; index < count && index < BLOCK_WORDS; index++) begin
            if (res_words[block*BLOCK_WORDS+index] !== cmp_words[lane][index])
              fail($sformatf("block %0d: word %0d differs between passes", block, index));
          end
        end
      end
      if (cycle - begin_cycle > WATCHDOG) begin
        fail($sformatf("watchdog: compressor lane %0d, block %0d", lane, block));
        $fatal(1, "cycle watchdog");
      end
    end
    cmp_out_ready_l[lane] <= 1'b0;
  endtask

  // Compressor page: the caller is at a clock edge, start goes out at once
  task automatic cmp_page(input int page, input int stall, input bit first, output int cycles);
    int begin_cycle = cycle;
    cmp_start <= 1'b1;
    @(posedge clk);
    cmp_start <= 1'b0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      fork
        automatic int lane_id = lane;
        cmp_feed(lane_id, page * NUM_LANES + lane_id, stall);
        cmp_collect(lane_id, page * NUM_LANES + lane_id, stall, first);
      join_none
    end
    wait fork;
    cycles = cycle - begin_cycle;
  endtask

  // Compressor pages back to back. The next start goes out as soon as every lane has taken
  // the 16 lines of the page before, and each lane takes the next page when it can.
  function automatic bit page_lines_taken(input int page);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (block_lines_taken[page*NUM_LANES+lane] != BLOCK_WORDS) return 1'b0;
    end
    return 1'b1;
  endfunction

  // The forked processes read module variables, not the task's, for Verilator
  int run_first;
  int run_count;
  int run_started;

  task automatic cmp_run(input int first, input int count, input int stall, input bit record);
    run_first   = first;
    run_count   = count;
    run_started = 0;
    for (int page = first; page < first + count; page++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) block_lines_taken[page*NUM_LANES+lane] = 0;
    end
    fork
      begin
        for (int page = run_first; page < run_first + run_count; page++) begin
          while ((page > run_first) && !page_lines_taken(page - 1)) @(posedge clk);
          cmp_start <= 1'b1;
          @(posedge clk);
          cmp_start <= 1'b0;
          run_started++;
        end
      end
    join_none
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      fork
        automatic int lane_id = lane;
        automatic int lane_stall = stall;
        for (int page = run_first; page < run_first + run_count; page++) begin
          while (run_started <= page - run_first) @(posedge clk);
          cmp_feed(lane_id, page * NUM_LANES + lane_id, lane_stall);
        end
        for (int page = run_first; page < run_first + run_count; page++) begin
          cmp_collect(lane_id, page * NUM_LANES + lane_id, lane_stall, 1'b0);
        end
      join_none
    end
    wait fork;
    if (record) begin
      for (int page = first; page < first + count; page++) begin
        int entry = 0;
        int finish = 0;
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          int block = page * NUM_LANES + lane;
          if (block_first_cycle[block] > entry) entry = block_first_cycle[block];
          if (block_done_cycle[block] > finish) finish = block_done_cycle[block];
        end
        $fdisplay(rate_file, "B %0d %0d %0d", page, entry, finish);
      end
    end
  endtask

  // Decompressor lane: stored words in
  task automatic dec_feed(input int lane, input int index, input int stall);
    int word = 0;
    int begin_cycle = cycle;
    bit valid = 1'b0;
    dec_words_taken[lane] = 0;
    while ((word < dec_case_count[index]) && !abort) begin
      if (cycle - begin_cycle > WATCHDOG) begin
        fail($sformatf("watchdog: decompressor lane %0d input, case %0d", lane, index));
        $fatal(1, "cycle watchdog");
      end
      if (!valid && ($urandom_range(99) >= stall)) valid = 1'b1;
      dec_in_valid_l[lane] <= valid;
      dec_in_data_l[lane]  <= dec_words[dec_case_base[index]+word];
      @(posedge clk);
      if (valid && dec_in_ready[lane]) begin
        word++;
        dec_words_taken[lane] = word;
        valid = 1'b0;
      end
    end
    dec_in_valid_l[lane] <= 1'b0;
  endtask

  // Decompressor lane: lines out, checked against the expected block
  task automatic dec_collect(input int lane, input int index, input int stall, output int cycles);
    int count = 0;
    int begin_cycle = cycle;
    bit done = 1'b0;
    while (!done && !abort) begin
      dec_out_ready_l[lane] <= ($urandom_range(99) >= stall);
      @(posedge clk);
      if (dec_out_valid[lane] && dec_out_ready_l[lane]) begin
        if (count >= BLOCK_WORDS) begin
          fail($sformatf("case %0d: more than 16 lines", index));
        end else begin
          if (dec_out_index[lane] != WORD_IDX_W'(count))
            fail($sformatf(
                 "case %0d: line index %0d, expected %0d", index, dec_out_index[lane], count));
          if ((dec_case_error[index] == 0) && (dec_out_data[lane] !== dec_expect[index*BLOCK_WORDS+count]))
            fail($sformatf("case %0d: line %0d differs", index, count));
        end
        count++;
      end
      if (dec_done[lane]) begin
        done = 1'b1;
        if (dec_error[lane] != 1'(dec_case_error[index]))
          fail($sformatf(
               "case %0d: error %0d, expected %0d", index, dec_error[lane], dec_case_error[index]));
        if ((dec_case_error[index] == 0) && (count != BLOCK_WORDS))
          fail($sformatf("case %0d: %0d lines", index, count));
        if (dec_words_taken[lane] != dec_case_count[index])
          fail($sformatf(
               "case %0d: done after %0d of %0d stored words",
               index,
               dec_words_taken[lane],
               dec_case_count[index]
               ));
      end
      if (cycle - begin_cycle > WATCHDOG) begin
        fail($sformatf("watchdog: decompressor lane %0d, case %0d", lane, index));
        $fatal(1, "cycle watchdog");
      end
    end
    dec_out_ready_l[lane] <= 1'b0;
    cycles = cycle - begin_cycle;
  endtask

  task automatic dec_group(input int group, input int stall, input bit record, output int cycles);
    int begin_cycle = cycle;
    int lane_cycles[NUM_LANES];
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      dec_len_l[lane] <= LEN_W'(dec_case_len[group*NUM_LANES+lane]);
    end
    dec_start <= 1'b1;
    @(posedge clk);
    dec_start <= 1'b0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      fork
        automatic int lane_id = lane;
        dec_feed(lane_id, group * NUM_LANES + lane_id, stall);
        dec_collect(lane_id, group * NUM_LANES + lane_id, stall, lane_cycles[lane_id]);
      join_none
    end
    wait fork;
    cycles = cycle - begin_cycle;
    if (record) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        $fdisplay(rate_file, "L %0d %0d", group * NUM_LANES + lane, lane_cycles[lane]);
      end
      $fdisplay(rate_file, "D %0d %0d", group, cycles);
    end
  endtask

  // Stored images of the first pass become decompressor cases
  task automatic add_loopback_cases();
    for (int block = 0; block < block_count; block++) begin
      int index = case_count;
      dec_case_len[index]   = (res_zero[block] != 0) ? 0 : ((res_raw[block] != 0) ? BLOCK_BYTES : res_len[block]);
      dec_case_count[index] = res_count[block];
      dec_case_base[index] = word_total;
      dec_case_error[index] = 0;
      for (int word = 0; word < res_count[block]; word++) begin
        dec_words[word_total+word] = res_words[block*BLOCK_WORDS+word];
      end
      for (int line = 0; line < BLOCK_WORDS; line++) begin
        dec_expect[index*BLOCK_WORDS+line] = cmp_lines[block*BLOCK_WORDS+line];
      end
      word_total += res_count[block];
      case_count++;
    end
  endtask

  task automatic write_results();
    int file;
    file = $fopen({vec_dir, "/cmp_out.txt"}, "w");
    for (int block = 0; block < block_count; block++) begin
      $fdisplay(file, "B %0d %0d %0d %0d", block, res_len[block], res_raw[block], res_zero[block]);
      for (int word = 0; word < res_early[block]; word++) begin
        $fdisplay(file, "E %0128h", res_early_words[block*STORED_WORDS+word]);
      end
      for (int word = 0; word < res_count[block]; word++) begin
        $fdisplay(file, "W %0128h", res_words[block*BLOCK_WORDS+word]);
      end
    end
    $fclose(file);
  endtask

  task automatic idle_drives();
    cmp_start <= 1'b0;
    dec_start <= 1'b0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      cmp_in_valid_l[lane]  <= 1'b0;
      cmp_in_data_l[lane]   <= '0;
      cmp_out_ready_l[lane] <= 1'b0;
      dec_len_l[lane]       <= '0;
      dec_in_valid_l[lane]  <= 1'b0;
      dec_in_data_l[lane]   <= '0;
      dec_out_ready_l[lane] <= 1'b0;
    end
  endtask

  // Reset in mid-traffic, then a start in the first cycle after reset
  task automatic reset_test(input int round);
    int page = round % (block_count / NUM_LANES);
    int group = round % (vector_cases / NUM_LANES);
    int cycles;
    int wait_cycles = 20 + $urandom_range(900);
    fork
      begin
        cmp_page(page, STRESS, 1'b0, cycles);
      end
      begin
        if (vector_cases > 0) dec_group(group, STRESS, 1'b0, cycles);
      end
    join_none
    repeat (wait_cycles) @(posedge clk);
    abort = 1'b1;
    @(posedge clk);
    wait fork;
    idle_drives();
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    abort = 1'b0;
    rst_n <= 1'b1;
    fork
      begin
        cmp_page(page, 0, 1'b0, cycles);
      end
      begin
        if (vector_cases > 0) dec_group(group, 0, 1'b0, cycles);
      end
    join
  endtask

  // Main sequence
  initial begin
    int cycles;
    int pages;
    int groups;
    longint cmp_cycles;
    longint dec_cycles;
    bit quick;
    if (!$value$plusargs("vecdir=%s", vec_dir)) vec_dir = ".";
    quick = $test$plusargs("quick");
    load_vectors();
    rate_file = $fopen({vec_dir, "/rates.txt"}, "w");
    idle_drives();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // First pass at full rate
    pages = block_count / NUM_LANES;
    cmp_cycles = 0;
    for (int page = 0; page < pages; page++) begin
      cmp_page(page, 0, 1'b1, cycles);
      $fdisplay(rate_file, "C %0d %0d", page, cycles);
      cmp_cycles += cycles;
    end
    write_results();
    $display("tb_cold: compressor, %0d pages at full rate, %0.1f cycles per page", pages,
             real'(cmp_cycles) / pages);

    if (!quick) begin
      cycles = cycle;
      cmp_run(0, pages, 0, 1'b1);
      $display("tb_cold: compressor, %0d pages back to back at full rate, %0.1f cycles per page",
               pages, real'(cycle - cycles) / pages);
    end

    if (!quick) begin
      groups = vector_cases / NUM_LANES;
      dec_cycles = 0;
      for (int group = 0; group < groups; group++) begin
        dec_group(group, 0, 1'b1, cycles);
        dec_cycles += cycles;
      end
      $display("tb_cold: decompressor, %0d groups at full rate, %0.1f cycles per group", groups,
               real'(dec_cycles) / groups);

      // Both directions at once, with idle cycles and back-pressure
      add_loopback_cases();
      fork
        begin
          cmp_run(0, pages, STRESS, 1'b0);
        end
        begin
          for (int group = 0; group < case_count / NUM_LANES; group++)
          dec_group(group, STRESS, 1'b0, cycles);
        end
      join
      $display("tb_cold: both directions under back-pressure, %0d pages back to back and %0d groups", pages,
               case_count / NUM_LANES);

      for (int round = 0; round < 6; round++) reset_test(round);
      $display("tb_cold: 6 resets in mid-traffic");
    end

    $fclose(rate_file);
    if (failures != 0) $fatal(1, "tb_cold: %0d failures", failures);
    $display("tb_cold: PASS");
    $finish;
  end

  bit reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  // verilog_format: off
  // Interface assertions
  a_cmp_start_pulse: assert property (@(posedge clk) disable iff (!rst_n)
    cmp_start |=> !cmp_start);
  a_dec_start_pulse: assert property (@(posedge clk) disable iff (!rst_n)
    dec_start |=> !dec_start);
  a_cmp_done_pulse: assert property (@(posedge clk) disable iff (!rst_n)
    (cmp_done & $past(cmp_done)) == '0);
  a_dec_done_pulse: assert property (@(posedge clk) disable iff (!rst_n)
    (dec_done & $past(dec_done)) == '0);
  a_dec_error_with_done: assert property (@(posedge clk) disable iff (!rst_n)
    (dec_error & ~dec_done) == '0);
  a_no_handshake_in_reset: assert property (@(posedge clk)
    reset_seen && !rst_n |-> (cmp_in_ready == '0) && (dec_in_ready == '0)
      && (cmp_out_valid == '0) && (dec_out_valid == '0));
  // verilog_format: on

endmodule
