// Types and helpers of the host ingress
package imc_ingress_pkg;
  import imc_pkg::*;

  // Every value of a tracker tag, so tables indexed by a tag are read inside their range
  localparam int TRK_SLOTS = 2 ** TRK_W;

  localparam int PORT_QUEUE_DEPTH = 4;
  localparam int LINES_W = BUF_W + 1;
  localparam int CNT_TRK_W = TRK_W;
  localparam int WFIFO_DEPTH = RSVD_TRACKERS + SHARED_TRACKERS;

  typedef enum logic [1:0] {
    ERR_NONE      = 2'd0,
    ERR_DISABLED  = 2'd1,
    ERR_BURST     = 2'd2,
    ERR_PARTITION = 2'd3
  } req_err_e;

  typedef enum logic [2:0] {
    TRK_FREE   = 3'd0,
    TRK_WAIT   = 3'd1,
    TRK_ACTIVE = 3'd2,
    TRK_PARKED = 3'd3,
    TRK_DONE   = 3'd4
  } trk_state_e;

  // Beat sequence of one burst, page offsets only
  typedef struct packed {
    logic [PAGE_OFFSET_W-1:0] addr;
    logic [2:0] size;
    logic [7:0] len;
    logic wrap;
  } burst_t;

  // Decoded AR or AW
  typedef struct packed {
    logic [HOST_ID_W-1:0] id;
    req_err_e err;
    logic [HPN_W-1:0] hpn;
    logic [LINE_W-1:0] first_line;
    logic [LINE_W-1:0] last_line;
    logic [LINES_W-1:0] lines;
    burst_t burst;
  } req_info_t;

  // Static fields of a tracker
  typedef struct packed {
    logic [TENANT_W-1:0] tenant;
    logic write;
    logic [HOST_ID_W-1:0] id;
    logic err;
    logic [HPN_W-1:0] hpn;
    logic [LINE_W-1:0] first_line;
    logic [LINE_W-1:0] last_line;
    logic [BUF_W-1:0] buf_base;
    logic [BUF_W-1:0] buf_start;
    burst_t burst;
  } trk_info_t;

  // Address of the next beat, wrapping inside the container of a WRAP burst
  function automatic logic [PAGE_OFFSET_W-1:0] next_beat_addr(
      input logic [2:0] size, input logic [7:0] len, input logic wrap,
      input logic [PAGE_OFFSET_W-1:0] addr);
    logic [PAGE_OFFSET_W:0] bytes;
    logic [PAGE_OFFSET_W:0] step;
    logic [PAGE_OFFSET_W:0] wrap_mask;
    bytes = (PAGE_OFFSET_W + 1)'(1) << size;
    step = ({1'b0, addr} & ~(bytes - 1'b1)) + bytes;
    wrap_mask = ((PAGE_OFFSET_W + 1)'(len) + 1'b1) << size;
    wrap_mask = wrap_mask - 1'b1;
    if (wrap) begin
      return PAGE_OFFSET_W'(({1'b0, addr} & ~wrap_mask) | (step & wrap_mask));
    end
    return PAGE_OFFSET_W'(step);
  endfunction

  // Byte lanes of one beat, from its address up to the end of its size
  // Each lane compares its own index with both ends, which is shallower than building the
  // two masks with 64-bit decrements.
  function automatic logic [STRB_W-1:0] beat_lanes(input logic [2:0] size,
                                                   input logic [LINE_W-1:0] offset);
    logic [LINE_W-1:0] high;
    logic [STRB_W-1:0] lanes;
    high = offset | LINE_W'((7'd1 << size) - 7'd1);
    for (int b = 0; b < STRB_W; b++) begin
      lanes[b] = (LINE_W'(b) >= offset) && (LINE_W'(b) <= high);
    end
    return lanes;
  endfunction

endpackage
