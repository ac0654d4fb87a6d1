// Chunk ownership of imc_alloc as concurrent assertions on a shadow map of the chunks held
module imc_alloc_props
  import imc_pkg::*;
#(
    parameter int NUM_LISTS  = NUM_TENANTS * (NUM_CLASSES - 1) + 1,
    parameter int NEXT_DEPTH = 3
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic       i_alloc_valid,
    input logic       o_alloc_ready,
    input alloc_req_t i_alloc,
    input logic       o_alloc_rsp_valid,
    input alloc_rsp_t o_alloc_rsp,
    input logic       i_free_valid,
    input logic       o_free_ready,
    input free_req_t  i_free,

    input logic       o_mem_rd_valid,
    input logic       i_mem_rd_ready,
    input mem_req_t   o_mem_rd,
    input logic       o_mem_wr_valid,
    input logic       i_mem_wr_ready,
    input mem_req_t   o_mem_wr,
    input logic       o_mem_wdata_valid,
    input logic       i_mem_wdata_ready,
    input mem_wdata_t o_mem_wdata,

    input logic [DRAM_ADDR_W-1:12]              i_rec_base,
    input logic [DRAM_ADDR_W-1:12]              i_data_base,
    input logic [  DRAM_ADDR_W:12]              i_data_limit,
    input logic                                 i_init_start,
    input logic                                 o_init_done,
    input logic                                 i_restore_start,
    input logic                                 o_idle,
    input logic                                 o_meta_err,
    input logic [   DRAM_ADDR_W:0]              o_free_bytes,
    input logic [ NUM_TENANTS-1:0][USAGE_W-1:0] o_chunk_bytes,

    // Heads, counts and cached next nodes of the free lists, from inside the unit
    input logic [NUM_LISTS-1:0][CHUNK_PTR_W-1:0]                  list_heads,
    input logic [NUM_LISTS-1:0][           31:0]                  list_counts,
    input logic [NUM_LISTS-1:0][ NEXT_DEPTH-1:0][CHUNK_PTR_W-1:0] list_nexts,
    input logic [NUM_LISTS-1:0][ NEXT_DEPTH-1:0]                  list_nexts_valid
);

  typedef logic [CHUNK_PTR_W-1:0] ptr_t;

  // Chunks held, by their first granule, and the granules they cover
  chunk_class_e held_class[ptr_t];
  logic [TENANT_W-1:0] held_tenant[ptr_t];
  bit held[ptr_t];
  logic [DRAM_ADDR_W:0] held_bytes;
  logic [NUM_TENANTS-1:0][USAGE_W-1:0] tenant_bytes;
  logic [DRAM_ADDR_W:0] area_bytes;
  logic [NUM_JOBS-1:0] alloc_out;
  logic [NUM_JOBS-1:0] close_out;
  chunk_class_e [NUM_JOBS-1:0] alloc_class;
  logic [NUM_JOBS-1:0][TENANT_W-1:0] alloc_tenant;
  logic map_valid;
  logic init_busy;
  logic sum_valid;

  // Write in progress
  logic addr_done;
  logic data_done;
  ptr_t write_beat;
  mem_wdata_t write_data;

  // Violations, found at one edge and asserted at the next
  logic bad_handout;
  logic bad_free;
  logic bad_header;
  logic bad_record;
  logic bad_header_read;
  logic bad_listed;

  ptr_t data_first;
  logic [CHUNK_PTR_W:0] data_end;
  ptr_t record_first;
  ptr_t record_end;

  assign data_first   = {i_data_base, 6'd0};
  assign data_end     = (CHUNK_PTR_W + 1)'({i_data_limit, 6'd0});
  assign record_first = {i_rec_base, 6'd0};
  assign record_end   = record_first + ptr_t'((i_data_limit - {1'b0, i_data_base} + 3'd3) >> 2);

  function automatic bit any_held(ptr_t first, chunk_class_e cclass);
    for (int granule = 0; granule < (1 << cclass); granule++) begin
      if (held.exists(first + ptr_t'(granule))) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // A record marks a node free over a granule that is held
  function automatic bit record_covers_held(ptr_t frame_first, logic [127:0] record);
    for (int offset = 0; offset < 64; offset++) begin
      if (held.exists(frame_first + ptr_t'(offset))) begin
        for (int cclass = 0; cclass < NUM_CLASSES; cclass++) begin
          if (record[(1<<(6-cclass))-1+(offset>>cclass)]) begin
            return 1'b1;
          end
        end
      end
    end
    return 1'b0;
  endfunction

  // A list head or cached next node lies inside the chunk
  function automatic bit listed(ptr_t first, chunk_class_e cclass);
    for (int list = 0; list < NUM_LISTS; list++) begin
      if (list_counts[list] != '0 && list_heads[list] >= first &&
          list_heads[list] < first + (ptr_t'(1) << cclass)) begin
        return 1'b1;
      end
      for (int depth = 0; depth < NEXT_DEPTH; depth++) begin
        if (list_nexts_valid[list][depth] && list_nexts[list][depth] >= first &&
            list_nexts[list][depth] < first + (ptr_t'(1) << cclass)) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  always_ff @(posedge i_clk) begin
    logic write_now;
    ptr_t beat;
    mem_wdata_t data;
    logic [DRAM_ADDR_W:0] bytes_in;
    logic [DRAM_ADDR_W:0] bytes_out;
    logic [NUM_TENANTS-1:0][USAGE_W-1:0] tenant_in;
    logic [NUM_TENANTS-1:0][USAGE_W-1:0] tenant_out;
    bytes_in   = '0;
    bytes_out  = '0;
    tenant_in  = '0;
    tenant_out = '0;
    bad_handout <= 1'b0;
    bad_free    <= 1'b0;
    bad_header  <= 1'b0;
    bad_record  <= 1'b0;
    bad_header_read <= 1'b0;
    bad_listed  <= 1'b0;
    if (!i_rst_n || i_init_start) begin
      held.delete();
      held_class.delete();
      held_tenant.delete();
      held_bytes <= '0;
      tenant_bytes <= '0;
      init_busy <= i_rst_n;
      area_bytes <= (DRAM_ADDR_W + 1)'({i_data_limit - {1'b0, i_data_base}, 12'd0});
      alloc_out <= '0;
      close_out <= '0;
      map_valid <= 1'b1;
      sum_valid <= 1'b1;
      addr_done <= 1'b0;
      data_done <= 1'b0;
    end else begin
      // A restore brings back chunks this map never saw, and an error loses one
      if (i_restore_start) begin
        map_valid <= 1'b0;
        sum_valid <= 1'b0;
      end
      if (o_meta_err) begin
        sum_valid <= 1'b0;
      end
      if (o_init_done) begin
        init_busy <= 1'b0;
      end

      if (i_alloc_valid && o_alloc_ready) begin
        alloc_out[i_alloc.job] <= 1'b1;
        close_out[i_alloc.job] <= i_alloc.close;
        alloc_class[i_alloc.job] <= i_alloc.cclass;
        alloc_tenant[i_alloc.job] <= i_alloc.tenant;
      end
      if (o_alloc_rsp_valid) begin
        alloc_out[o_alloc_rsp.job] <= 1'b0;
        // A close request hands out no chunk
        if (o_alloc_rsp.ok && map_valid && !close_out[o_alloc_rsp.job]) begin
          chunk_class_e cclass;
          cclass = alloc_class[o_alloc_rsp.job];
          bad_handout <= any_held(
              o_alloc_rsp.ptr, cclass
          ) || o_alloc_rsp.ptr < data_first || {1'b0, o_alloc_rsp.ptr} >= data_end ||
              (o_alloc_rsp.ptr & ((ptr_t'(1) << cclass) - 1'b1)) != '0;
          bad_listed <= listed(o_alloc_rsp.ptr, cclass);
          held_class[o_alloc_rsp.ptr] = cclass;
          held_tenant[o_alloc_rsp.ptr] = alloc_tenant[o_alloc_rsp.job];
          tenant_in[alloc_tenant[o_alloc_rsp.job]] = USAGE_W'(class_bytes(cclass));
          for (int granule = 0; granule < (1 << cclass); granule++) begin
            held[o_alloc_rsp.ptr+ptr_t'(granule)] = 1'b1;
          end
          bytes_in = (DRAM_ADDR_W + 1)'(class_bytes(cclass));
        end
      end
      if (i_free_valid && o_free_ready && map_valid) begin
        bad_free <= !held_class.exists(
            i_free.ptr
        ) || held_class[i_free.ptr] != i_free.cclass || held_tenant[i_free.ptr] != i_free.tenant;
        held_class.delete(i_free.ptr);
        held_tenant.delete(i_free.ptr);
        tenant_out[i_free.tenant] = USAGE_W'(class_bytes(i_free.cclass));
        for (int granule = 0; granule < (1 << i_free.cclass); granule++) begin
          held.delete(i_free.ptr + ptr_t'(granule));
        end
        bytes_out = (DRAM_ADDR_W + 1)'(class_bytes(i_free.cclass));
      end

      held_bytes <= held_bytes + bytes_in - bytes_out;
      for (int tenant = 0; tenant < NUM_TENANTS; tenant++) begin
        tenant_bytes[tenant] <= tenant_bytes[tenant] + tenant_in[tenant] - tenant_out[tenant];
      end

      // Reads into the data area are header reads of free chunks, for a pop or a merge
      if (o_mem_rd_valid && i_mem_rd_ready && map_valid) begin
        ptr_t read_beat;
        read_beat = o_mem_rd.addr[DRAM_ADDR_W-1:6];
        if (read_beat >= data_first && {1'b0, read_beat} < data_end) begin
          bad_header_read <= held.exists(read_beat);
        end
      end

      // Headers and records written by the allocator
      write_now = (addr_done || (o_mem_wr_valid && i_mem_wr_ready)) &&
          (data_done || (o_mem_wdata_valid && i_mem_wdata_ready));
      beat = addr_done ? write_beat : o_mem_wr.addr[DRAM_ADDR_W-1:6];
      data = data_done ? write_data : o_mem_wdata;
      if (o_mem_wr_valid && i_mem_wr_ready) begin
        write_beat <= o_mem_wr.addr[DRAM_ADDR_W-1:6];
      end
      if (o_mem_wdata_valid && i_mem_wdata_ready) begin
        write_data <= o_mem_wdata;
      end
      addr_done <= (addr_done || (o_mem_wr_valid && i_mem_wr_ready)) && !write_now;
      data_done <= (data_done || (o_mem_wdata_valid && i_mem_wdata_ready)) && !write_now;
      if (write_now && map_valid) begin
        if (beat >= data_first && {1'b0, beat} < data_end) begin
          bad_header <= held.exists(beat);
        end else if (beat >= record_first && beat < record_end) begin
          for (int slot = 0; slot < 4; slot++) begin
            if (data.strb[16*slot] && record_covers_held(
                    data_first + ((((beat - record_first) << 2) + ptr_t'(slot)) << 6),
                    data.data[128*slot+:128]
                )) begin
              bad_record <= 1'b1;
            end
          end
        end
      end
    end
  end

  // No chunk has two owners
  a_handout_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !bad_handout);
  a_free_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !bad_free);
  a_header_not_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !bad_header);
  a_record_not_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !bad_record);
  a_header_read_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !bad_header_read);
  a_handout_unlisted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !bad_listed);
  a_bytes_balance :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sum_valid && o_idle && alloc_out == '0 && !i_alloc_valid && !i_free_valid |->
        o_free_bytes + held_bytes == area_bytes);
  a_chunk_bytes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    map_valid && !init_busy && o_idle && alloc_out == '0 && !i_alloc_valid && !i_free_valid |->
        o_chunk_bytes == tenant_bytes);

endmodule

bind imc_alloc imc_alloc_props u_props (
    .*,
    .list_heads      (u_lists.head_r),
    .list_counts     (u_lists.count_r),
    .list_nexts      (u_lists.next_r),
    .list_nexts_valid(u_lists.next_valid_r)
);
