// Internal types of the hot-page unit
package imc_hot_pkg;
  import imc_pkg::*;

  // Sizes
  localparam int NUM_SLOTS = 64;
  localparam int SLOT_W = 6;
  localparam int OWN_SLOTS = 4;
  localparam int SHARED_SLOTS = NUM_SLOTS - NUM_TENANTS * OWN_SLOTS;
  localparam int NUM_LINE_ENTRIES = 8;
  localparam int LE_W = 3;
  localparam int NUM_BURSTS = 64;
  localparam int BURST_W = 6;
  localparam int BEAT_BUF_DEPTH = 256;
  localparam int CREDIT_W = 9;
  localparam int RD_RESERVE_BEATS = 16;
  localparam int RD_SHARED_BEATS = BEAT_BUF_DEPTH - NUM_TENANTS * RD_RESERVE_BEATS;
  localparam int RD_SHARED_BURSTS = NUM_BURSTS - NUM_TENANTS;
  localparam int NUM_WR_ENTRIES = 16;
  localparam int WR_ENTRY_W = 4;
  localparam int WR_RESERVE_ENTRIES = 2;
  localparam int WR_SHARED_ENTRIES = NUM_WR_ENTRIES - NUM_TENANTS * WR_RESERVE_ENTRIES;
  localparam int WR_SHARED_CAP = 3;
  localparam int WR_TENANT_ENTRIES = WR_RESERVE_ENTRIES + WR_SHARED_CAP;
  localparam int MAX_RD_BEATS = 16;
  localparam int MAX_WR_BEATS = 4;
  localparam int WR_WAIT_W = $clog2(WR_TENANT_ENTRIES * MAX_WR_BEATS + 1);
  localparam int COMMIT_DEPTH = 8;
  // Write backlog of a tenant, in pool lines, commit credits and waiting beats
  localparam int BACKLOG_W = $clog2(NUM_LINE_ENTRIES + COMMIT_DEPTH + (1 << WR_WAIT_W));

  // Held tenants. A tenant whose commit head has waited this many cycles for its field update
  // gives back every line behind the head. The wait is longer than the update arbitration and
  // shorter than any entry refill, so an update that misses always leads to a hold.
  localparam int UPD_HOLD_WAIT = 8;
  // A tenant has at most five pool entries and five commit credits, and it issues no new line
  // while lines it gave back are still waiting to go again.
  localparam int REPLAY_DEPTH = 10;
  localparam int LINE_COUNT_W = LINE_W + 1;
  localparam int BEAT_PTR_W = CHUNK_PTR_W;
  localparam int DEC_TAG_W = 1 + 1 + 1 + SLOT_W + LE_W + TENANT_W + BUF_W;

  // Request context kept for the life of a request
  typedef struct packed {
    logic [TRK_W-1:0] tag;
    logic [TENANT_W-1:0] tenant;
    logic write;
    logic [HPN_W-1:0] hpn;
    logic [LINE_W-1:0] first_line;
    logic [LINE_W-1:0] last_line;
    logic [BUF_W-1:0] buf_base;
    page_type_e ptype;
    logic [LINES_PER_PAGE-1:0] zero_map;
    logic [MAX_EXC-1:0][LINE_W-1:0] exc_line;
    logic [EXC_COUNT_W-1:0] exc_count;
    slot_size_e slot_size;
    logic [CHUNK_PTR_W-1:0] chunk_ptr;
  } req_info_t;

  // One outstanding DRAM read, named by its ctx
  typedef struct packed {
    logic rmw;
    logic [SLOT_W-1:0] slot;
    logic [LE_W-1:0] entry;
    logic [LINE_W-1:0] first_line;
    logic [LINE_W-1:0] last_line;
    slot_size_e size;
    logic [TENANT_W-1:0] tenant;
    logic [BUF_W-1:0] buf_idx;
  } burst_t;

  // Decoder tag
  typedef struct packed {
    logic rmw;
    logic zero;
    logic mem_err;
    logic [SLOT_W-1:0] slot;
    logic [LE_W-1:0] entry;
    logic [TENANT_W-1:0] tenant;
    logic [BUF_W-1:0] buf_idx;
  } dec_tag_t;

  // Encoder tag
  typedef struct packed {
    logic bad;
    logic [SLOT_W-1:0] slot;
    logic [LINE_W-1:0] line;
  } enc_tag_t;

  localparam int ENC_TAG_W = $bits(enc_tag_t);

  // Line in the commit stage, with the rule inputs and addresses of its request
  typedef struct packed {
    enc_tag_t              tag;
    logic                  page_zero;
    logic                  last;
    logic                  zero;
    logic                  zero_bit;
    logic                  exc_hit;
    logic                  fits;
    slot_size_e            size;
    logic [BEAT_PTR_W-1:0] slot_addr;
    logic [BEAT_PTR_W-1:0] exc_addr;
    logic [BEAT_PTR_W-1:0] exc_base;
  } commit_meta_t;

  // Lines per 64 B beat, as a shift
  function automatic logic [1:0] lines_per_beat_shift(input slot_size_e size);
    case (size)
      SLOT_16: return 2'd2;
      SLOT_32: return 2'd1;
      default: return 2'd0;
    endcase
  endfunction

  // Beat of line i within the slot array
  function automatic logic [LINE_W-1:0] slot_beat(input slot_size_e size,
                                                  input logic [LINE_W-1:0] line);
    return line >> lines_per_beat_shift(size);
  endfunction

  // Beat offset of the first exception
  function automatic logic [LINE_W:0] exc_base_beat(input slot_size_e size);
    case (size)
      SLOT_16: return 7'd16;
      SLOT_32: return 7'd32;
      SLOT_64: return 7'd64;
      default: return 7'd0;
    endcase
  endfunction

  // Exception held by a line, as {hit, index}
  function automatic logic [EXC_W:0] exc_lookup(input logic [MAX_EXC-1:0][LINE_W-1:0] exc_line,
                                                input logic [EXC_COUNT_W-1:0] exc_count,
                                                input logic [LINE_W-1:0] line);
    logic [EXC_W:0] result;
    result = '0;
    for (int k = MAX_EXC - 1; k >= 0; k--) begin
      if (EXC_COUNT_W'(k) < exc_count && exc_line[k] == line) begin
        result = {1'b1, EXC_W'(k)};
      end
    end
    return result;
  endfunction

endpackage
