// DRAM behind the allocator's memory port, with writes landing long after reads
module alloc_dram_model
  import imc_pkg::*;
#(
    parameter int READ_DELAY_MAX  = 8,
    parameter int WRITE_DELAY_MIN = 40,
    parameter int WRITE_DELAY_MAX = 400
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic       i_rd_valid,
    output logic       o_rd_ready,
    input  mem_req_t   i_rd,
    output logic       o_rdata_valid,
    output mem_rdata_t o_rdata,
    input  logic       i_wr_valid,
    output logic       o_wr_ready,
    input  mem_req_t   i_wr,
    input  logic       i_wdata_valid,
    output logic       o_wdata_ready,
    input  mem_wdata_t i_wdata,
    output logic       o_b_valid,
    output mem_bresp_t o_b
);

  typedef struct {
    logic [CHUNK_PTR_W-1:0] beat;
    logic [DATA_W-1:0]      data;
    logic [STRB_W-1:0]      strb;
    logic [MEM_CTX_W-1:0]   ctx;
    longint                 due;
    bit                     fail;
  } pending_write_t;

  typedef struct {
    mem_req_t req;
    longint   due;
    bit       fail;
  } pending_read_t;

  logic           [DATA_W-1:0] mem            [logic [CHUNK_PTR_W-1:0]];
  pending_write_t              writes         [$];
  pending_read_t               reads          [$];
  mem_req_t                    addr_queue     [$];
  mem_wdata_t                  data_queue     [$];

  longint                      cycle;
  int                          errors;
  int                          reads_seen;
  int                          writes_seen;
  int                          busy_percent;
  bit                          fail_next_read;
  bit                          fail_next_b;
  // Error on the access numbered fail_access_at, counting reads as they are taken and writes
  // as their address and data pair up, from 1 after access_count is cleared
  int                          access_count;
  int                          fail_access_at;
  bit                          failed_read;
  bit                          failed_write;
  logic      [CHUNK_PTR_W-1:0] failed_beat;
  // A write answered with an error is dropped instead of landing
  bit                          lose_failed_write;
  // Cycles added to the B of the next write
  int                          extra_delay_next;

  initial begin
    errors         = 0;
    reads_seen     = 0;
    writes_seen    = 0;
    busy_percent   = 30;
    fail_next_read = 0;
    fail_next_b    = 0;
    access_count   = 0;
    fail_access_at = 0;
    failed_read    = 0;
    failed_write   = 0;
    failed_beat    = '0;
    lose_failed_write = 0;
    extra_delay_next = 0;
  end

  // Contents, never-written beats read as fixed random bytes
  function automatic logic [DATA_W-1:0] peek(input logic [CHUNK_PTR_W-1:0] beat);
    if (!mem.exists(beat)) begin
      logic [DATA_W-1:0] fill;
      for (int word = 0; word < DATA_W / 32; word++) begin
        fill[32*word+:32] = $urandom;
      end
      mem[beat] = fill;
    end
    return mem[beat];
  endfunction

  function automatic void poke(input logic [CHUNK_PTR_W-1:0] beat, input logic [DATA_W-1:0] data);
    mem[beat] = data;
  endfunction

  function automatic int pending_on(input logic [CHUNK_PTR_W-1:0] beat);
    int count;
    count = 0;
    foreach (writes[index]) begin
      if (writes[index].beat == beat) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic int pending_in(input logic [CHUNK_PTR_W-1:0] first,
                                    input logic [CHUNK_PTR_W-1:0] beats);
    int count;
    count = 0;
    foreach (writes[index]) begin
      if (writes[index].beat >= first && writes[index].beat < first + beats) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic int pending_outside(input logic [CHUNK_PTR_W-1:0] first,
                                         input logic [CHUNK_PTR_W-1:0] beats);
    return writes.size() - pending_in(first, beats);
  endfunction

  function automatic void dump();
    foreach (writes[index]) begin
      $display("dram: pending write %0d beat %h ctx %0d due %0d strb %h", index,
               writes[index].beat, writes[index].ctx, writes[index].due, writes[index].strb);
    end
  endfunction

  function automatic int pending_count();
    return writes.size() + addr_queue.size() + data_queue.size();
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rd_ready    <= 1'b0;
      o_wr_ready    <= 1'b0;
      o_wdata_ready <= 1'b0;
      o_rdata_valid <= 1'b0;
      o_b_valid     <= 1'b0;
      cycle         <= 0;
      // The DRAM controller is reset with the block and drops what it holds
      writes.delete();
      reads.delete();
      addr_queue.delete();
      data_queue.delete();
    end else begin
      cycle         <= cycle + 1;
      o_rdata_valid <= 1'b0;
      o_b_valid     <= 1'b0;

      // Reads, checked against writes still in flight
      if (i_rd_valid && o_rd_ready) begin
        pending_read_t read;
        reads_seen++;
        if (pending_on(i_rd.addr[DRAM_ADDR_W-1:6]) != 0) begin
          $error("dram: read of beat %h while a write to it is outstanding",
                 i_rd.addr[DRAM_ADDR_W-1:6]);
          errors++;
        end
        if (i_rd.len != 0 || i_rd.mclass != CLASS_META || !i_rd.bg) begin
          $error("dram: read request fields %p", i_rd);
          errors++;
        end
        read.req = i_rd;
        read.due = cycle + 1 + $urandom_range(READ_DELAY_MAX);
        access_count++;
        read.fail = (access_count == fail_access_at);
        if (read.fail) begin
          failed_read = 1;
          failed_beat = i_rd.addr[DRAM_ADDR_W-1:6];
        end
        reads.push_back(read);
      end
      if (reads.size() != 0 && reads[0].due <= cycle) begin
        pending_read_t read;
        read = reads.pop_front();
        o_rdata_valid <= 1'b1;
        o_rdata.ctx   <= read.req.ctx;
        o_rdata.beat  <= '0;
        o_rdata.last  <= 1'b1;
        o_rdata.data  <= peek(read.req.addr[DRAM_ADDR_W-1:6]);
        o_rdata.resp  <= (fail_next_read || read.fail) ? RESP_SLVERR : RESP_OKAY;
        fail_next_read = 0;
      end

      // Write address and data pair up in order
      if (i_wr_valid && o_wr_ready) begin
        if (i_wr.len != 0 || i_wr.mclass != CLASS_META || !i_wr.bg) begin
          $error("dram: write request fields %p", i_wr);
          errors++;
        end
        addr_queue.push_back(i_wr);
      end
      if (i_wdata_valid && o_wdata_ready) begin
        if (!i_wdata.last) begin
          $error("dram: write data without last");
          errors++;
        end
        data_queue.push_back(i_wdata);
      end
      if (addr_queue.size() != 0 && data_queue.size() != 0) begin
        pending_write_t write;
        mem_req_t       request;
        mem_wdata_t     payload;
        request = addr_queue.pop_front();
        payload = data_queue.pop_front();
        writes_seen++;
        if (pending_on(request.addr[DRAM_ADDR_W-1:6]) != 0) begin
          $error("dram: two writes to beat %h outstanding", request.addr[DRAM_ADDR_W-1:6]);
          errors++;
        end
        write.beat = request.addr[DRAM_ADDR_W-1:6];
        write.data = payload.data;
        write.strb = payload.strb;
        write.ctx  = request.ctx;
        write.due  = cycle + $urandom_range(WRITE_DELAY_MAX, WRITE_DELAY_MIN) + extra_delay_next;
        extra_delay_next = 0;
        access_count++;
        write.fail = (access_count == fail_access_at);
        if (write.fail) begin
          failed_write = 1;
          failed_beat = write.beat;
        end
        writes.push_back(write);
      end

      // The oldest due write lands and answers; later writes may land first
      foreach (writes[index]) begin
        if (writes[index].due <= cycle) begin
          logic [DATA_W-1:0] data;
          data = peek(writes[index].beat);
          for (int byte_index = 0; byte_index < STRB_W; byte_index++) begin
            if (writes[index].strb[byte_index]) begin
              data[8*byte_index+:8] = writes[index].data[8*byte_index+:8];
            end
          end
          if (!(lose_failed_write && (fail_next_b || writes[index].fail))) begin
            mem[writes[index].beat] = data;
          end
          o_b_valid <= 1'b1;
          o_b.ctx   <= writes[index].ctx;
          o_b.resp  <= (fail_next_b || writes[index].fail) ? RESP_SLVERR : RESP_OKAY;
          fail_next_b = 0;
          writes.delete(index);
          break;
        end
      end

      o_rd_ready    <= ($urandom_range(99) >= busy_percent);
      o_wr_ready    <= ($urandom_range(99) >= busy_percent);
      o_wdata_ready <= ($urandom_range(99) >= busy_percent);
    end
  end

endmodule
