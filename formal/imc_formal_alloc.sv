// Proof harness of imc_alloc: a shadow map of the chunks held, and a small DRAM behind the
// allocator's memory port holding the headers and the frame record
module imc_formal_alloc (
    input wire clk,

    input wire        alloc_valid,
    input wire        alloc_close,
    input wire        alloc_job,
    input wire [1:0]  alloc_tenant,
    input wire [2:0]  alloc_class,
    input wire        free_valid,
    input wire [1:0]  free_tenant,
    input wire [2:0]  free_class,
    input wire [28:0] free_ptr,

    input wire         mem_rd_ready,
    input wire         mem_rdata_valid,
    input wire [511:0] mem_rdata_fill,
    input wire         mem_wr_ready,
    input wire         mem_wdata_ready,
    input wire         mem_b_valid,
    input wire [15:0]  mem_b_ctx
);

  // Data area of one frame at frame 2, its record at frame 1. Chunks are 2 KB and 4 KB, so the
  // shadow map and the headers are kept per 2 KB unit.
  localparam MIN_CLASS = 5;
  localparam FRAMES = 1;
  localparam UNIT = 1 << MIN_CLASS;
  localparam UNITS = FRAMES * 64 / UNIT;
  localparam UNIT_BYTES = 64 * UNIT;
  localparam DATA_PTR = 2 * 64;
  localparam REC_PTR = 1 * 64;
  localparam CTRL_PTR = 0;
  localparam TABLE_DEPTH = 2;
  localparam COUNT_W = 2;
  localparam LISTS = 25;
  localparam SHARED_LIST = 24;
  localparam OP_LIMIT = 58;
  localparam B_LATENCY = 5;

  reg init = 1'b1;
  always @(posedge clk) init <= 1'b0;
`ifdef STEP
  wire rst_n = 1'b1;
`else
  wire rst_n = !init;
`endif

  wire         alloc_ready;
  wire         rsp_valid;
  wire         rsp_job;
  wire         rsp_ok;
  wire [28:0]  rsp_ptr;
  wire         free_ready;
  wire         mem_rd_valid;
  wire [34:0]  mem_rd_addr;
  wire [7:0]   mem_rd_len;
  wire         mem_wr_valid;
  wire [34:0]  mem_wr_addr;
  wire [7:0]   mem_wr_len;
  wire [15:0]  mem_wr_ctx;
  wire         mem_wdata_valid;
  wire [511:0] mem_wdata;
  wire [63:0]  mem_wstrb;
  wire         mem_wlast;
  wire         idle;
  wire         meta_err;
  wire         image_flag;
  wire [35:0]  free_bytes;
  wire [511:0] mem_rdata;
  wire [LISTS*29-1:0] list_head;
  wire [LISTS*COUNT_W-1:0] list_count;
  wire [LISTS-1:0]    list_nonempty;
  wire [22:0]         frontier;
  wire [22:0]         frames_total;
  wire                quiet;

  imc_formal_alloc_shell dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_alloc_valid    (alloc_valid),
      .o_alloc_ready    (alloc_ready),
      .i_alloc_close    (alloc_close),
      .i_alloc_job      (alloc_job),
      .i_alloc_tenant   (alloc_tenant),
      .i_alloc_class    (alloc_class),
      .o_alloc_rsp_valid(rsp_valid),
      .o_alloc_rsp_job  (rsp_job),
      .o_alloc_rsp_ok   (rsp_ok),
      .o_alloc_rsp_ptr  (rsp_ptr),
      .i_free_valid     (free_valid),
      .o_free_ready     (free_ready),
      .i_free_tenant    (free_tenant),
      .i_free_class     (free_class),
      .i_free_ptr       (free_ptr),
      .o_mem_rd_valid   (mem_rd_valid),
      .i_mem_rd_ready   (mem_rd_ready),
      .o_mem_rd_addr    (mem_rd_addr),
      .o_mem_rd_len     (mem_rd_len),
      .i_mem_rdata_valid(mem_rdata_valid),
      .i_mem_rdata      (mem_rdata),
      .o_mem_wr_valid   (mem_wr_valid),
      .i_mem_wr_ready   (mem_wr_ready),
      .o_mem_wr_addr    (mem_wr_addr),
      .o_mem_wr_len     (mem_wr_len),
      .o_mem_wr_ctx     (mem_wr_ctx),
      .o_mem_wdata_valid(mem_wdata_valid),
      .i_mem_wdata_ready(mem_wdata_ready),
      .o_mem_wdata      (mem_wdata),
      .o_mem_wstrb      (mem_wstrb),
      .o_mem_wlast      (mem_wlast),
      .i_mem_b_valid    (mem_b_valid),
      .i_mem_b_ctx      (mem_b_ctx),
      .i_rec_base       (23'd1),
      .i_data_base      (23'd2),
      .i_data_limit     (24'd2 + FRAMES),
      .o_idle           (idle),
      .o_meta_err       (meta_err),
      .o_image_flag     (image_flag),
      .o_free_bytes     (free_bytes),
      .o_list_head      (list_head),
      .o_list_count     (list_count),
      .o_list_nonempty  (list_nonempty),
      .o_frontier       (frontier),
      .o_frames_total   (frames_total),
      .o_quiet          (quiet)
  );

  // Shadow ownership map, one bit per unit
  reg [UNITS-1:0] held;
  reg [UNITS-1:0] held_start;
  reg [UNITS-1:0][2:0] held_class;
  reg [UNITS-1:0][1:0] held_tenant;
  reg [1:0] alloc_out;
  reg [1:0] alloc_out_close;
  reg [1:0][2:0] alloc_out_class;
  reg [1:0][1:0] alloc_out_tenant;

  // DRAM: the first 16 bytes of every unit and the frame records
  reg [127:0] header [0:UNITS-1];
  reg [FRAMES*128-1:0] record;
  reg read_out;
  reg [28:0] read_beat;
  reg write_addr_done;
  reg write_data_done;
  reg [28:0] write_beat;
  reg [15:0] write_ctx;
  reg [511:0] write_data;
  reg [63:0] write_strb;
  reg [TABLE_DEPTH-1:0] b_owed;
  reg [TABLE_DEPTH-1:0][28:0] owed_beat;
  reg [B_LATENCY-1:0] b_next;
  reg [B_LATENCY-1:0] b_next_ctx;

  wire alloc_fire = alloc_valid && alloc_ready;
  wire free_fire = free_valid && free_ready;
  wire read_fire = mem_rd_valid && mem_rd_ready;
  wire addr_fire = mem_wr_valid && mem_wr_ready;
  wire data_fire = mem_wdata_valid && mem_wdata_ready;
  wire [28:0] free_rel = free_ptr - DATA_PTR;
  wire [28:0] rsp_rel = rsp_ptr - DATA_PTR;
  wire [2:0] rsp_class = alloc_out_class[rsp_job];
  wire [28:0] read_rel = mem_rd_addr[34:6] - DATA_PTR;

  // Read data of a header or a record, the rest of the beat is free
  wire [28:0] beat_rel = read_beat - DATA_PTR;
`ifdef FAST
  wire [511:0] fill = 0;
`else
  wire [511:0] fill = mem_rdata_fill;
`endif
  assign mem_rdata = (read_beat == REC_PTR) ? {fill[511:FRAMES*128], record} :
      {fill[511:128], header[beat_rel >> MIN_CLASS]};

  // The write completes once its address and data have both been taken
  wire write_now = (write_addr_done || addr_fire) && (write_data_done || data_fire);
  wire [28:0] now_beat = write_addr_done ? write_beat : mem_wr_addr[34:6];
  wire [15:0] now_ctx = write_addr_done ? write_ctx : mem_wr_ctx;
  wire [511:0] now_data = write_data_done ? write_data : mem_wdata;
  wire [63:0] now_strb = write_data_done ? write_strb : mem_wstrb;
  wire [28:0] now_rel = now_beat - DATA_PTR;

  integer b;
  integer k;
  reg [FRAMES*128-1:0] record_next;
  always @* begin
    record_next = record;
    for (b = 0; b < FRAMES * 16; b = b + 1) begin
      if (now_strb[b]) record_next[8*b+:8] = now_data[8*b+:8];
    end
  end

  reg [127:0] header_next;
  always @* begin
    header_next = header[now_rel >> MIN_CLASS];
    for (k = 0; k < 16; k = k + 1) begin
      if (now_strb[k]) header_next[8*k+:8] = now_data[8*k+:8];
    end
  end

  // Requests: fields steady until taken, a job asks for one chunk at a time, and a free names a
  // chunk held by its tenant with its class
  always @* begin
`ifndef STEP
    if (init) assume(!alloc_valid && !free_valid && !mem_rdata_valid && !mem_b_valid);
`endif
    if (alloc_valid) begin
      assume(alloc_class >= MIN_CLASS && alloc_class <= 3'd6);
      assume(!alloc_out[alloc_job]);
    end
    if (free_valid) begin
      assume(free_ptr >= DATA_PTR && free_rel < UNITS * UNIT);
      assume(free_rel % UNIT == 0);
      assume(held_start[free_rel >> MIN_CLASS] && held_class[free_rel >> MIN_CLASS] == free_class);
      assume(held_tenant[free_rel >> MIN_CLASS] == free_tenant);
    end
    if (mem_rdata_valid) assume(read_out);
    if (mem_b_valid) assume(mem_b_ctx < TABLE_DEPTH && b_owed[mem_b_ctx]);
`ifdef STEP
    // One operation, offered in the first cycle. The allocator ignores requests until it rests
    // again, and a request offered at that rest starts the next step.
    if (init) assume(!(alloc_valid && free_valid));
    if (!init) assume(!alloc_valid && !free_valid);
`ifdef STEP_FREE
    if (init) assume(free_valid);
`else
    if (init) assume(!free_valid);
`endif
`endif
`ifdef FAST
    // Every request is taken at once, read data follows a cycle later and a B B_LATENCY cycles
    // after the write
    assume(mem_rd_ready && mem_wr_ready && mem_wdata_ready);
    assume(mem_rdata_valid == read_out);
    assume(mem_b_valid == b_next[B_LATENCY-1] && mem_b_ctx == {15'd0, b_next_ctx[B_LATENCY-1]});
`endif
  end

  always @(posedge clk) begin
    if (!init) begin
      if ($past(alloc_valid && !alloc_ready)) begin
        assume(alloc_valid && alloc_close == $past(alloc_close) && alloc_job == $past(alloc_job) &&
               alloc_tenant == $past(alloc_tenant) && alloc_class == $past(alloc_class));
      end
      if ($past(free_valid && !free_ready)) begin
        assume(free_valid && free_tenant == $past(free_tenant) &&
               free_class == $past(free_class) && free_ptr == $past(free_ptr));
      end
    end
  end

  // Shadow map as it stands once this cycle's response is taken
  integer u;
  reg [UNITS-1:0] held_v;
  reg [UNITS-1:0] held_start_v;
  reg [UNITS-1:0][2:0] held_class_v;
  reg [UNITS-1:0][1:0] held_tenant_v;
  reg [1:0] alloc_out_v;
  always @* begin
    held_v        = held;
    held_start_v  = held_start;
    held_class_v  = held_class;
    held_tenant_v = held_tenant;
    alloc_out_v   = alloc_out;
    u = 0;
    if (rsp_valid) begin
      alloc_out_v[rsp_job] = 1'b0;
      if (rsp_ok && !alloc_out_close[rsp_job]) begin
        for (u = 0; u < UNITS; u = u + 1) begin
          if (((u << MIN_CLASS) >> rsp_class) == (rsp_rel >> rsp_class)) held_v[u] = 1'b1;
        end
        held_start_v[rsp_rel >> MIN_CLASS]  = 1'b1;
        held_class_v[rsp_rel >> MIN_CLASS]  = rsp_class;
        held_tenant_v[rsp_rel >> MIN_CLASS] = alloc_out_tenant[rsp_job];
      end
    end
  end

  integer g;
  always @(posedge clk) begin
`ifdef STEP
    if (1'b0) begin
`else
    if (init) begin
`endif
      held       <= 0;
      held_start <= 0;
      alloc_out  <= 0;
      read_out   <= 1'b0;
      write_addr_done <= 1'b0;
      write_data_done <= 1'b0;
      b_owed     <= 0;
      b_next     <= 0;
    end else begin
      held          <= held_v;
      held_start    <= held_start_v;
      held_class    <= held_class_v;
      held_tenant   <= held_tenant_v;
      alloc_out     <= alloc_out_v;
      if (alloc_fire) begin
        alloc_out[alloc_job]        <= 1'b1;
        alloc_out_close[alloc_job]  <= alloc_close;
        alloc_out_class[alloc_job]  <= alloc_class;
        alloc_out_tenant[alloc_job] <= alloc_tenant;
      end
      if (free_fire) begin
        for (g = 0; g < UNITS; g = g + 1) begin
          if (((g << MIN_CLASS) >> free_class) == (free_rel >> free_class)) held[g] <= 1'b0;
        end
        held_start[free_rel >> MIN_CLASS] <= 1'b0;
      end

      if (read_fire) begin
        read_out  <= 1'b1;
        read_beat <= mem_rd_addr[34:6];
      end
      if (mem_rdata_valid) read_out <= 1'b0;

      if (addr_fire) begin
        write_beat <= mem_wr_addr[34:6];
        write_ctx  <= mem_wr_ctx;
      end
      if (data_fire) begin
        write_data <= mem_wdata;
        write_strb <= mem_wstrb;
      end
      write_addr_done <= (write_addr_done || addr_fire) && !write_now;
      write_data_done <= (write_data_done || data_fire) && !write_now;
      b_next     <= {b_next[B_LATENCY-2:0], write_now};
      b_next_ctx <= {b_next_ctx[B_LATENCY-2:0], now_ctx[0]};
      if (write_now) begin
        b_owed[now_ctx[0]] <= 1'b1;
        owed_beat[now_ctx[0]] <= now_beat;
        if (now_beat == REC_PTR) record <= record_next;
        else if (now_beat != CTRL_PTR) header[now_rel >> MIN_CLASS] <= header_next;
      end
      if (mem_b_valid) b_owed[mem_b_ctx[0]] <= 1'b0;
    end
  end

  // A chunk handed out lies in the data area, aligned to its size, clear of every chunk held,
  // and no write into it or onto its frame's record waits for its B
  integer h;
  always @* begin
    h = 0;
    if (!init && rsp_valid) begin
      assert(alloc_out[rsp_job]);
      // Every B is OKAY here, so a close request always ends with the block closed
      if (alloc_out_close[rsp_job]) begin
        assert(rsp_ok && !image_flag);
      end else if (rsp_ok) begin
        assert(rsp_ptr >= DATA_PTR && rsp_rel < UNITS * UNIT);
        assert((rsp_rel & ((29'd1 << rsp_class) - 1)) == 0);
        for (h = 0; h < UNITS; h = h + 1) begin
          if (((h << MIN_CLASS) >> rsp_class) == (rsp_rel >> rsp_class)) assert(!held[h]);
        end
        for (h = 0; h < TABLE_DEPTH; h = h + 1) begin
          if (b_owed[h]) begin
            assert(owed_beat[h] != REC_PTR);
            assert(((owed_beat[h] - DATA_PTR) >> rsp_class) != (rsp_rel >> rsp_class));
          end
        end
      end
    end
  end

  // DRAM accesses go to the header of a chunk nobody holds, to a record that marks no node over a
  // held unit as free, or to the magic word of the control block. A header read is a pop or a merge, so it never names a held chunk.
  integer f;
  integer c;
  integer o;
  always @* begin
    f = 0;
    c = 0;
    o = 0;
    if (!init) begin
      if (mem_rd_valid) begin
        assert(mem_rd_len == 0);
        assert(mem_rd_addr[34:6] == REC_PTR ||
               (mem_rd_addr[34:6] >= DATA_PTR && read_rel < UNITS * UNIT &&
                read_rel % UNIT == 0 && !held[read_rel >> MIN_CLASS]));
      end
      if (mem_wr_valid) assert(mem_wr_len == 0 && mem_wr_ctx < TABLE_DEPTH);
      if (mem_wdata_valid) assert(mem_wlast);
      if (write_now) begin
        // Nothing outside the control block is written while it may hold a valid image
        if (image_flag) assert(now_beat == CTRL_PTR);
        if (now_beat == REC_PTR) begin
          assert(now_strb[63:FRAMES*16] == 0);
          for (f = 0; f < FRAMES; f = f + 1) begin
            for (o = 0; o < 64; o = o + 1) begin
              for (c = 0; c < 7; c = c + 1) begin
                if (held[(f * 64 + o) >> MIN_CLASS]) begin
                  assert(!record_next[f*128 + (1 << (6 - c)) - 1 + (o >> c)]);
                end
              end
            end
          end
        end else if (now_beat == CTRL_PTR) begin
          // Only the close of the control block reaches it, as no command is issued
          assert(now_strb == 64'hF && now_data[31:0] == 0);
        end else begin
          assert(now_beat >= DATA_PTR && now_rel < UNITS * UNIT && now_rel % UNIT == 0);
          assert(now_strb[63:16] == 0);
          assert(!held[now_rel >> MIN_CLASS]);
        end
      end
    end
  end

  // The head of a list is never a chunk held
  integer l;
  reg [28:0] head_rel;
  always @* begin
    l = 0;
    head_rel = 0;
    if (!init) begin
      for (l = 0; l < LISTS; l = l + 1) begin
        head_rel = list_head[l*29+:29] - DATA_PTR;
        if (list_nonempty[l]) begin
          assert(list_head[l*29+:29] >= DATA_PTR && head_rel < UNITS * UNIT);
          assert(!held[head_rel >> MIN_CLASS]);
        end
      end
    end
  end

  // Allocator state between two operations. With one frame of two 2 KB units, the frame is
  // beyond the frontier, held whole, free whole on the shared list, split with one half held
  // and the other on its tenant's 2 KB list, or split with both halves held. DRAM holds the
  // matching record, and the header of every listed chunk ends its list both ways.
  localparam [28:0] LOW_PTR = DATA_PTR;
  localparam [28:0] HIGH_PTR = DATA_PTR + UNIT;
  integer l2;
  reg [LISTS-1:0] listed;
  always @* begin
    for (l2 = 0; l2 < LISTS; l2 = l2 + 1) listed[l2] = list_count[l2*COUNT_W+:COUNT_W] != 0;
  end

  wire [1:0] low_tenant = held_tenant_v[0];
  wire [1:0] high_tenant = held_tenant_v[1];
  wire [4:0] low_list = 5'd6 * low_tenant + 5'd5;
  wire [4:0] high_list = 5'd6 * high_tenant + 5'd5;
  wire low_header_ends = header[0][63:0] == 0;
  wire high_header_ends = header[1][63:0] == 0;

  wire frame_fresh = frontier == 0 && held_v == 0 && held_start_v == 0 && listed == 0 &&
      free_bytes == 4096;
  wire whole_held = held_v == 2'b11 && held_start_v == 2'b01 && held_class_v[0] == 6 &&
      listed == 0 && record[2:0] == 3'b000 && free_bytes == 0;
  wire whole_free = held_v == 0 && held_start_v == 0 && listed == (25'd1 << SHARED_LIST) &&
      list_count[SHARED_LIST*COUNT_W+:COUNT_W] == 1 && list_head[SHARED_LIST*29+:29] == LOW_PTR &&
      low_header_ends && record[2:0] == 3'b001 && free_bytes == 4096;
  wire both_held = held_v == 2'b11 && held_start_v == 2'b11 && held_class_v[0] == 5 &&
      held_class_v[1] == 5 && low_tenant == high_tenant && listed == 0 &&
      record[2:0] == 3'b000 && free_bytes == 0;
  wire low_held = held_v == 2'b01 && held_start_v == 2'b01 && held_class_v[0] == 5 &&
      listed == (25'd1 << low_list) && list_count[low_list*COUNT_W+:COUNT_W] == 1 &&
      list_head[low_list*29+:29] == HIGH_PTR && high_header_ends && record[2:0] == 3'b100 &&
      free_bytes == 2048;
  wire high_held = held_v == 2'b10 && held_start_v == 2'b10 && held_class_v[1] == 5 &&
      listed == (25'd1 << high_list) && list_count[high_list*COUNT_W+:COUNT_W] == 1 &&
      list_head[high_list*29+:29] == LOW_PTR && low_header_ends && record[2:0] == 3'b010 &&
      free_bytes == 2048;
  wire frame_carved = frontier == 1 && record[127] && record[126:3] == 0 &&
      (whole_held || whole_free || both_held || low_held || high_held);

  integer u2;
  wire rest = idle && quiet;
  wire consistent = rest && frames_total == FRAMES && alloc_out_v == 0 && !read_out &&
      !write_addr_done && !write_data_done && b_owed == 0 &&
`ifdef FAST
      b_next == 0 &&
`endif
      (frame_fresh || frame_carved);

  // Every time the allocator rests, its state is one of the above
`ifdef STEP
  // A chunk handed out in the first cycle is not yet in the registered map
  always @* begin
    if (init) begin
      assume(consistent);
      if (rsp_valid && rsp_ok) begin
        assume(!held_start[rsp_rel >> MIN_CLASS]);
        for (u2 = 0; u2 < UNITS; u2 = u2 + 1) begin
          if (((u2 << MIN_CLASS) >> rsp_class) == (rsp_rel >> rsp_class)) assume(!held[u2]);
        end
      end
    end
  end
`endif
  always @* begin
    if (!init && idle) assert(consistent);
  end

`ifdef STEP
  // An operation started in the first cycle ends within OP_LIMIT cycles
  reg [7:0] cycles = 0;
  reg rested = 1'b0;
  always @(posedge clk) begin
    if (cycles != 8'hff) cycles <= cycles + 1'b1;
    if (!init && idle) rested <= 1'b1;
  end
  always @* begin
    if (!init && !idle && !rested) assert(cycles < OP_LIMIT);
  end
`endif

  // Free bytes and held bytes make up the data area whenever the allocator rests
  integer n;
  reg [35:0] held_bytes;
  always @* begin
    held_bytes = 0;
    for (n = 0; n < UNITS; n = n + 1) held_bytes = held_bytes + (held[n] ? UNIT_BYTES : 36'd0);
    if (!init && idle && alloc_out == 0 && !free_valid && !alloc_valid) begin
      assert(free_bytes + held_bytes == FRAMES * 4096);
    end
  end

`ifdef COVER
  // Non-vacuity on one schedule: tenant 0 takes a 2 KB chunk from a new frame and frees it,
  // which merges it with its free buddy, and tenant 1 then takes the merged 4 KB chunk
  reg [1:0] handed;
  reg freed;
  reg freeing;
  reg merged;
  reg merged_out;
  reg [28:0] first_ptr;
  reg [28:0] buddy_rel;
  always @(posedge clk) begin
    if (init) begin
      handed     <= 0;
      freed      <= 1'b0;
      freeing    <= 1'b0;
      merged     <= 1'b0;
      merged_out <= 1'b0;
    end else begin
      if (rsp_valid && rsp_ok && handed != 2'd3) handed <= handed + 1'b1;
      if (rsp_valid && rsp_ok && handed == 0) first_ptr <= rsp_ptr;
      if (free_fire) begin
        freed   <= 1'b1;
        freeing <= 1'b1;
      end
      if (alloc_fire) freeing <= 1'b0;
      if (freeing && read_fire && mem_rd_addr[34:6] != REC_PTR && !merged) begin
        merged    <= 1'b1;
        buddy_rel <= read_rel;
      end
      if (merged && rsp_valid && rsp_ok && rsp_class == 6 &&
          (rsp_rel >> rsp_class) == (buddy_rel >> rsp_class)) begin
        merged_out <= 1'b1;
      end
    end
  end

  always @* begin
    if (!init) begin
      assume(!alloc_close);
      if (handed == 0) begin
        if (alloc_out == 0) begin
          assume(alloc_valid && alloc_job == 0 && alloc_tenant == 0 && alloc_class == 5);
        end else begin
          assume(!alloc_valid);
        end
        assume(!free_valid);
      end else if (!freed) begin
        assume(!alloc_valid);
        assume(free_valid && free_ptr == first_ptr && free_tenant == 0 && free_class == 5);
      end else begin
        if (alloc_out == 0) begin
          assume(alloc_valid && alloc_job == 0 && alloc_tenant == 1 && alloc_class == 6);
        end else begin
          assume(!alloc_valid);
        end
        assume(!free_valid);
      end
    end
  end

  always @* begin
    if (!init) begin
      cover(handed == 1);
      cover(freed && alloc_fire);
      cover(merged);
      cover(merged_out);
    end
  end
`endif

`ifdef COVER_RESET
  // Non-vacuity of the reset task: a chunk is handed out, and a close request is answered,
  // within its depth
  always @* begin
    if (!init) begin
      cover(rsp_valid && rsp_ok && !alloc_out_close[rsp_job]);
      cover(rsp_valid && rsp_ok && alloc_out_close[rsp_job]);
    end
  end
`endif

endmodule
