// Proof harness of imc_alloc: a shadow map of the chunks held, and a small DRAM behind the
// allocator's memory port holding the headers and the frame records
module imc_formal_alloc (
    input wire clk,

    input wire        alloc_valid,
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

  // Data area of FRAMES frames from frame 2, records at frame 1
  localparam FRAMES = 2;
  localparam GRANULES = FRAMES * 64;
  localparam DATA_PTR = 2 * 64;
  localparam REC_PTR = 1 * 64;
  localparam TABLE_DEPTH = 8;

  reg init = 1'b1;
  always @(posedge clk) init <= 1'b0;
  wire rst_n = !init;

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
  wire [35:0]  free_bytes;
  wire [511:0] mem_rdata;

  imc_formal_alloc_shell dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_alloc_valid    (alloc_valid),
      .o_alloc_ready    (alloc_ready),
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
      .o_free_bytes     (free_bytes)
  );

  // Shadow ownership map, one bit per 64 B granule
  reg [GRANULES-1:0] held;
  reg [GRANULES-1:0] held_start;
  reg [GRANULES-1:0][2:0] held_class;
  reg [GRANULES-1:0][1:0] held_tenant;
  reg [1:0] alloc_out;
  reg [1:0][2:0] alloc_out_class;
  reg [1:0][1:0] alloc_out_tenant;

  // DRAM: the first 16 bytes of every data beat and the records of the frames
  reg [127:0] header [0:GRANULES-1];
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

  wire alloc_fire = alloc_valid && alloc_ready;
  wire free_fire = free_valid && free_ready;
  wire read_fire = mem_rd_valid && mem_rd_ready;
  wire addr_fire = mem_wr_valid && mem_wr_ready;
  wire data_fire = mem_wdata_valid && mem_wdata_ready;
  wire [28:0] free_rel = free_ptr - DATA_PTR;
  wire [28:0] rsp_rel = rsp_ptr - DATA_PTR;
  wire [2:0] rsp_class = alloc_out_class[rsp_job];

  // Read data of a header or a record, the rest of the beat is free
  wire [28:0] read_rel = read_beat - DATA_PTR;
  assign mem_rdata = (read_beat == REC_PTR) ? {mem_rdata_fill[511:FRAMES*128], record} :
      {mem_rdata_fill[511:128], header[read_rel[6:0]]};

  // The write completes once its address and data have both been taken
  wire write_now = (write_addr_done || addr_fire) && (write_data_done || data_fire);
  wire [28:0] now_beat = write_addr_done ? write_beat : mem_wr_addr[34:6];
  wire [15:0] now_ctx = write_addr_done ? write_ctx : mem_wr_ctx;
  wire [511:0] now_data = write_data_done ? write_data : mem_wdata;
  wire [63:0] now_strb = write_data_done ? write_strb : mem_wstrb;
  wire [28:0] now_rel = now_beat - DATA_PTR;

  integer b;
  reg [FRAMES*128-1:0] record_next;
  always @* begin
    record_next = record;
    for (b = 0; b < FRAMES * 16; b = b + 1) begin
      if (now_strb[b]) record_next[8*b+:8] = now_data[8*b+:8];
    end
  end

  reg [127:0] header_next;
  always @* begin
    header_next = header[now_rel[6:0]];
    for (b = 0; b < 16; b = b + 1) begin
      if (now_strb[b]) header_next[8*b+:8] = now_data[8*b+:8];
    end
  end

  // Requests: fields steady until taken, a job asks for one chunk at a time, and a free names a
  // chunk held by its tenant with its class
  always @* begin
    if (init) assume(!alloc_valid && !free_valid && !mem_rdata_valid && !mem_b_valid);
    if (alloc_valid) begin
      assume(alloc_class <= 3'd6);
      assume(!alloc_out[alloc_job]);
    end
    if (free_valid) begin
      assume(free_ptr >= DATA_PTR && free_rel < GRANULES);
      assume(held_start[free_rel] && held_class[free_rel] == free_class);
      assume(held_tenant[free_rel] == free_tenant);
    end
    if (mem_rdata_valid) assume(read_out);
    if (mem_b_valid) assume(mem_b_ctx < TABLE_DEPTH && b_owed[mem_b_ctx]);
  end

  always @(posedge clk) begin
    if (!init) begin
      if ($past(alloc_valid && !alloc_ready)) begin
        assume(alloc_valid && alloc_job == $past(alloc_job) &&
               alloc_tenant == $past(alloc_tenant) && alloc_class == $past(alloc_class));
      end
      if ($past(free_valid && !free_ready)) begin
        assume(free_valid && free_tenant == $past(free_tenant) &&
               free_class == $past(free_class) && free_ptr == $past(free_ptr));
      end
    end
  end

  integer g;
  always @(posedge clk) begin
    if (init) begin
      held      <= 0;
      held_start <= 0;
      alloc_out <= 0;
      read_out  <= 1'b0;
      write_addr_done <= 1'b0;
      write_data_done <= 1'b0;
      b_owed    <= 0;
    end else begin
      if (alloc_fire) begin
        alloc_out[alloc_job]       <= 1'b1;
        alloc_out_class[alloc_job] <= alloc_class;
        alloc_out_tenant[alloc_job] <= alloc_tenant;
      end
      if (rsp_valid) begin
        alloc_out[rsp_job] <= 1'b0;
        if (rsp_ok) begin
          for (g = 0; g < GRANULES; g = g + 1) begin
            if ((g >> rsp_class) == (rsp_rel >> rsp_class)) held[g] <= 1'b1;
          end
          held_start[rsp_rel[6:0]]  <= 1'b1;
          held_class[rsp_rel[6:0]]  <= rsp_class;
          held_tenant[rsp_rel[6:0]] <= alloc_out_tenant[rsp_job];
        end
      end
      if (free_fire) begin
        for (g = 0; g < GRANULES; g = g + 1) begin
          if ((g >> free_class) == (free_rel >> free_class)) held[g] <= 1'b0;
        end
        held_start[free_rel[6:0]] <= 1'b0;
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
      if (write_now) begin
        b_owed[now_ctx[2:0]] <= 1'b1;
        owed_beat[now_ctx[2:0]] <= now_beat;
        if (now_beat == REC_PTR) record <= record_next;
        else header[now_rel[6:0]] <= header_next;
      end
      if (mem_b_valid) b_owed[mem_b_ctx[2:0]] <= 1'b0;
    end
  end

  // A chunk handed out lies in the data area, aligned to its size, clear of every chunk held,
  // and no write into it or onto its frame's record waits for its B
  always @* begin
    if (!init && rsp_valid) begin
      assert(alloc_out[rsp_job]);
      if (rsp_ok) begin
        assert(rsp_ptr >= DATA_PTR && rsp_rel < GRANULES);
        assert((rsp_rel & ((29'd1 << rsp_class) - 1)) == 0);
        for (g = 0; g < GRANULES; g = g + 1) begin
          if ((g >> rsp_class) == (rsp_rel >> rsp_class)) assert(!held[g]);
        end
        for (g = 0; g < TABLE_DEPTH; g = g + 1) begin
          if (b_owed[g]) begin
            assert(owed_beat[g] != REC_PTR);
            assert(((owed_beat[g] - DATA_PTR) >> rsp_class) != (rsp_rel >> rsp_class));
          end
        end
      end
    end
  end

  // DRAM writes go to the header of a chunk nobody holds, or to a record that marks no node
  // over a held granule as free
  integer f;
  integer c;
  integer o;
  always @* begin
    if (!init) begin
      if (mem_rd_valid) begin
        assert(mem_rd_len == 0);
        assert(mem_rd_addr[34:6] == REC_PTR ||
               (mem_rd_addr[34:6] >= DATA_PTR && mem_rd_addr[34:6] < DATA_PTR + GRANULES));
      end
      if (mem_wr_valid) assert(mem_wr_len == 0 && mem_wr_ctx < TABLE_DEPTH);
      if (mem_wdata_valid) assert(mem_wlast);
      if (write_now) begin
        if (now_beat == REC_PTR) begin
          assert(now_strb[63:FRAMES*16] == 0);
          for (f = 0; f < FRAMES; f = f + 1) begin
            for (o = 0; o < 64; o = o + 1) begin
              for (c = 0; c < 7; c = c + 1) begin
                if (held[f*64+o]) assert(!record_next[f*128 + (1 << (6 - c)) - 1 + (o >> c)]);
              end
            end
          end
        end else begin
          assert(now_beat >= DATA_PTR && now_rel < GRANULES);
          assert(now_strb[63:16] == 0);
          assert(!held[now_rel[6:0]]);
        end
      end
    end
  end

  // Free bytes and held bytes make up the data area whenever the allocator rests
  integer n;
  reg [35:0] held_bytes;
  always @* begin
    held_bytes = 0;
    for (n = 0; n < GRANULES; n = n + 1) held_bytes = held_bytes + (held[n] ? 36'd64 : 36'd0);
    if (!init && idle && alloc_out == 0 && !free_valid && !alloc_valid) begin
      assert(free_bytes + held_bytes == FRAMES * 4096);
    end
  end

`ifdef COVER
  // Depth reached by the proof: a chunk handed out, freed, and its frame whole again
  reg [3:0] handed;
  reg freed;
  always @(posedge clk) begin
    if (init) begin
      handed <= 0;
      freed  <= 1'b0;
    end else begin
      if (rsp_valid && rsp_ok && handed != 4'hf) handed <= handed + 1;
      if (free_fire) freed <= 1'b1;
    end
  end
  always @* begin
    if (!init) begin
      cover(handed == 1);
      cover(handed == 2);
      cover(freed && idle);
      cover(freed && handed == 3);
    end
  end
`endif

endmodule
