// On-chip state of the free lists: head, count and a few cached next nodes of each list
module imc_alloc_lists
  import imc_pkg::*;
#(
    parameter int NUM_LISTS = 25,
    parameter int COUNT_W = 32,
    parameter int NEXT_DEPTH = 3,
    localparam int LIST_W = $clog2(NUM_LISTS)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_clear,

    // Selected list
    input  logic [     LIST_W-1:0] i_sel,
    output logic [CHUNK_PTR_W-1:0] o_head,
    output logic [CHUNK_PTR_W-1:0] o_next,
    output logic                   o_next_valid,
    output logic [    COUNT_W-1:0] o_count,

    // Push or pop on the selected list
    input logic                   i_push,
    input logic [CHUNK_PTR_W-1:0] i_push_ptr,
    input logic                   i_pop,
    input logic [CHUNK_PTR_W-1:0] i_pop_next,
    input logic                   i_unlink,

    // Control block image, eight lists of 8 B per beat
    input  logic              i_load,
    input  logic [       2:0] i_load_beat,
    input  logic [DATA_W-1:0] i_load_data,
    input  logic [       2:0] i_save_beat,
    output logic [DATA_W-1:0] o_save_data,

    output logic [NUM_LISTS-1:0] o_nonempty,
    output logic [  COUNT_W-1:0] o_shared_count
);

  localparam int LISTS_PER_BEAT = 8;

  logic [NUM_LISTS-1:0][CHUNK_PTR_W-1:0]                  head_r;
  logic [NUM_LISTS-1:0][ NEXT_DEPTH-1:0][CHUNK_PTR_W-1:0] next_r;
  logic [NUM_LISTS-1:0][ NEXT_DEPTH-1:0]                  next_valid_r;
  logic [NUM_LISTS-1:0][    COUNT_W-1:0]                  count_r;
  logic [NUM_LISTS-1:0]                                   sel_hot_r;
  logic [  COUNT_W-1:0]                                   count_up_r;
  logic [  COUNT_W-1:0]                                   count_down_r;

  // Selected list, as an AND-OR multiplexer
  always_comb begin
    o_head       = '0;
    o_next       = '0;
    o_next_valid = 1'b0;
    o_count      = '0;
    for (int list = 0; list < NUM_LISTS; list++) begin
      if (i_sel == LIST_W'(list)) begin
        o_head       = head_r[list];
        o_next       = next_r[list][0];
        o_next_valid = next_valid_r[list][0];
        o_count      = count_r[list];
      end
    end
  end

  always_comb begin
    for (int list = 0; list < NUM_LISTS; list++) begin
      o_nonempty[list] = (count_r[list] != '0);
    end
  end

  assign o_shared_count = count_r[NUM_LISTS-1];

  // The select is decoded, and the selected count stepped both ways, a cycle ahead, so a push
  // or pop updates its list straight from flops. The controller settles the select at least one
  // cycle before each update and never updates lists in two cycles in a row.
  always_ff @(posedge i_clk) begin
    for (int list = 0; list < NUM_LISTS; list++) begin
      sel_hot_r[list] <= (i_sel == LIST_W'(list));
    end
    count_up_r   <= o_count + 1'b1;
    count_down_r <= o_count - 1'b1;
  end

  // Save image
  always_comb begin
    o_save_data = '0;
    for (int list = 0; list < NUM_LISTS; list++) begin
      if (i_save_beat == 3'(1 + list / LISTS_PER_BEAT)) begin
        o_save_data[64*(list%LISTS_PER_BEAT)+:32]    = 32'(head_r[list]);
        o_save_data[64*(list%LISTS_PER_BEAT)+32+:32] = 32'(count_r[list]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      head_r       <= '0;
      next_r       <= '0;
      next_valid_r <= '0;
      count_r      <= '0;
    end else if (i_load) begin
      // Restored lists have no cached nodes, later pops read them from the headers
      for (int list = 0; list < NUM_LISTS; list++) begin
        if (i_load_beat == 3'(1 + list / LISTS_PER_BEAT)) begin
          head_r[list]       <= i_load_data[64*(list%LISTS_PER_BEAT)+:CHUNK_PTR_W];
          count_r[list]      <= i_load_data[64*(list%LISTS_PER_BEAT)+32+:COUNT_W];
          next_valid_r[list] <= '0;
        end
      end
    end else begin
      for (int list = 0; list < NUM_LISTS; list++) begin
        if (sel_hot_r[list] && i_push) begin
          head_r[list]          <= i_push_ptr;
          next_r[list][0]       <= (count_r[list] != '0) ? head_r[list] : '0;
          next_valid_r[list][0] <= 1'b1;
          for (int depth = 1; depth < NEXT_DEPTH; depth++) begin
            next_r[list][depth]       <= next_r[list][depth-1];
            next_valid_r[list][depth] <= next_valid_r[list][depth-1];
          end
          count_r[list] <= count_up_r;
        end else if (sel_hot_r[list] && i_pop) begin
          head_r[list] <= i_pop_next;
          for (int depth = 0; depth < NEXT_DEPTH - 1; depth++) begin
            next_r[list][depth]       <= next_r[list][depth+1];
            next_valid_r[list][depth] <= next_valid_r[list][depth+1];
          end
          next_valid_r[list][NEXT_DEPTH-1] <= 1'b0;
          count_r[list]                    <= count_down_r;
        end else if (sel_hot_r[list] && i_unlink) begin
          // A chunk taken from the middle may sit in the cache, so drop the cache
          next_valid_r[list] <= '0;
          count_r[list]      <= count_down_r;
        end
      end
    end
  end

  // Assertions
  a_sel_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_push || i_pop || i_unlink) |-> int'(i_sel) < NUM_LISTS);
  a_select_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_push || i_pop || i_unlink) |-> $stable(i_sel));
  a_updates_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_push || i_pop || i_unlink || i_clear || i_load) |=> !(i_push || i_pop || i_unlink));
  a_push_or_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({i_push, i_pop, i_unlink}));
  a_unlink_middle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_unlink |-> o_count > COUNT_W'(1));
  a_pop_nonempty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_count != '0);
  a_pop_known_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_pop && o_next_valid |-> i_pop_next == o_next);
  a_last_pop_ends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_pop && o_count == COUNT_W'(1) |-> i_pop_next == '0);

endmodule
