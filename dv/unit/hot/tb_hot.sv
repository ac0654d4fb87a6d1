// Unit testbench of the hot-page unit and its line codec
module tb_hot;
  import imc_pkg::*;
  import tb_hot_model_pkg::*;

  localparam int WATCHDOG_CYCLES = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int errors = 0;
  longint cycle = 0;

  always #5 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $error("watchdog: no finish after %0d cycles", WATCHDOG_CYCLES);
      $finish;
    end
  end

  function automatic void fail(input string msg);
    errors++;
    $error("%s", msg);
  endfunction

  // ------------------------------------------------------------------------------------------
  // Codec: encoder straight into the decoder, one line per cycle
  logic         enc_in_valid = 1'b0;
  logic [ 15:0] enc_in_tag;
  logic [511:0] enc_in_line;
  logic         enc_valid;
  logic [ 15:0] enc_tag;
  logic         enc_zero;
  logic         enc_fits16;
  logic         enc_fits32;
  logic [255:0] enc_image;
  logic [511:0] enc_line;

  imc_hot_enc #(
      .TAG_W(16)
  ) u_enc (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_valid    (enc_in_valid),
      .i_tag      (enc_in_tag),
      .i_line     (enc_in_line),
      .o_valid    (enc_valid),
      .o_tag      (enc_tag),
      .o_zero     (enc_zero),
      .o_fits16   (enc_fits16),
      .o_fits32   (enc_fits32),
      .o_slot16_32(enc_image),
      .o_line     (enc_line)
  );

  logic               dec_in_valid;
  logic       [ 15:0] dec_in_tag;
  slot_size_e         dec_in_size;
  logic       [511:0] dec_in_slot;
  logic               dec_valid;
  logic       [ 15:0] dec_tag;
  logic               dec_bad;
  logic       [511:0] dec_line;
  logic               dec_direct = 1'b0;
  logic               dec_direct_valid = 1'b0;
  logic       [ 15:0] dec_direct_tag;
  slot_size_e         dec_direct_size;
  logic       [511:0] dec_direct_slot;

  // Slots of 16 B get their upper bytes filled with noise, as a neighbour would
  always_comb begin
    if (dec_direct) begin
      dec_in_valid = dec_direct_valid;
      dec_in_tag   = dec_direct_tag;
      dec_in_size  = dec_direct_size;
      dec_in_slot  = dec_direct_slot;
    end else begin
      dec_in_valid = enc_valid;
      dec_in_tag   = enc_tag;
      if (enc_fits16) begin
        dec_in_size = SLOT_16;
        dec_in_slot = {enc_line[511:128], enc_image[127:0]};
      end else if (enc_fits32) begin
        dec_in_size = SLOT_32;
        dec_in_slot = {enc_line[511:256], enc_image};
      end else begin
        dec_in_size = SLOT_64;
        dec_in_slot = enc_line;
      end
    end
  end

  imc_hot_dec #(
      .TAG_W(16)
  ) u_dec (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_valid    (dec_in_valid),
      .i_tag      (dec_in_tag),
      .i_slot_size(dec_in_size),
      .i_slot     (dec_in_slot),
      .o_valid    (dec_valid),
      .o_tag      (dec_tag),
      .o_bad      (dec_bad),
      .o_line     (dec_line)
  );

  logic [511:0] codec_lines        [int];
  logic         codec_expect_bad   [int];
  logic [511:0] codec_expect_line  [int];
  int           codec_enc_seen = 0;
  int           codec_dec_seen = 0;
  int           kind_count         [8];

  always @(posedge clk) begin
    if (rst_n && enc_valid) begin
      automatic enc_result_t m = encode(codec_lines[enc_tag]);
      logic [255:0] want_image;
      for (int k = 0; k < 32; k++) want_image[8*k+:8] = m.image[k];
      if (m.header == 0) want_image = '0;
      codec_enc_seen++;
      if (enc_zero !== m.zero || enc_fits16 !== m.fits16 || enc_fits32 !== m.fits32)
        fail($sformatf(
             "enc flags tag %0d: got z%0b f16%0b f32%0b want z%0b f16%0b f32%0b",
             enc_tag,
             enc_zero,
             enc_fits16,
             enc_fits32,
             m.zero,
             m.fits16,
             m.fits32
             ));
      if (enc_image !== want_image)
        fail(
            $sformatf(
            "enc image tag %0d header %0h: got %h want %h", enc_tag, m.header, enc_image, want_image
            ));
      if (enc_line !== codec_lines[enc_tag]) fail($sformatf("enc line tag %0d", enc_tag));
    end
    if (rst_n && dec_valid) begin
      codec_dec_seen++;
      if (!dec_direct) begin
        if (dec_bad || dec_line !== codec_lines[dec_tag])
          fail($sformatf(
               "round trip tag %0d: bad %0b got %h want %h",
               dec_tag,
               dec_bad,
               dec_line,
               codec_lines[dec_tag]
               ));
      end else begin
        if (dec_bad !== codec_expect_bad[dec_tag] ||
            (!dec_bad && dec_line !== codec_expect_line[dec_tag]))
          fail($sformatf(
               "decode tag %0d: bad %0b want %0b", dec_tag, dec_bad, codec_expect_bad[dec_tag]));
      end
    end
  end

  task automatic codec_test(input int count);
    automatic int tag = 0;
    // Fixed edge lines first
    logic [511:0] edges[$];
    edges.push_back('0);
    for (int kind = 1; kind < 11; kind++)
      for (int r = 0; r < 6; r++) edges.push_back(gen_line(kind));
    for (int i = 0; i < count + edges.size(); i++) begin
      logic [511:0] line;
      automatic int kind = $urandom_range(0, 10);
      line = (i < edges.size()) ? edges[i] : gen_line(kind);
      codec_lines[tag] = line;
      begin
        automatic enc_result_t m = encode(line);
        kind_count[m.zero?0 : (m.header==0?6 : m.header)]++;
      end
      @(negedge clk);
      enc_in_valid = 1'b1;
      enc_in_tag   = 16'(tag);
      enc_in_line  = line;
      tag++;
    end
    @(negedge clk);
    enc_in_valid = 1'b0;
    repeat (10) @(negedge clk);
    if (codec_enc_seen != tag || codec_dec_seen != tag)
      fail($sformatf(
           "codec lost lines: sent %0d enc %0d dec %0d", tag, codec_enc_seen, codec_dec_seen));
    for (int k = 0; k < 7; k++)
      if (kind_count[k] == 0) fail($sformatf("codec test made no line of class %0d", k));
    $display(
        "codec: %0d lines round trip, classes zero/REP8/B8D1/B4D1/B8D2/B8D3/raw = %0d/%0d/%0d/%0d/%0d/%0d/%0d",
        tag, kind_count[0], kind_count[1], kind_count[2], kind_count[3], kind_count[4],
        kind_count[5], kind_count[6]);
  endtask

  // Direct decoder cases: every header byte in 16 B and 32 B slots, plus 0 B slots
  task automatic decoder_header_test();
    automatic int tag = 0;
    dec_direct = 1'b1;
    codec_dec_seen = 0;
    for (int size_code = 0; size_code < 3; size_code++) begin
      for (int h = 0; h < 256; h += (h < 8 ? 1 : 37)) begin
        line_bytes_t b;
        logic [511:0] want;
        automatic int s = model_slot_bytes(size_code);
        foreach (b[k]) b[k] = byte'($urandom());
        b[0] = byte'(h);
        @(negedge clk);
        dec_direct_valid = 1'b1;
        dec_direct_tag   = 16'(tag);
        dec_direct_size  = slot_size_e'(size_code);
        dec_direct_slot  = from_bytes(b);
        begin
          automatic line_bytes_t cut = b;
          for (int k = s; k < 64; k++) cut[k] = 0;
          codec_expect_bad[tag]  = decode(cut, s, want);
          codec_expect_line[tag] = want;
        end
        tag++;
      end
    end
    @(negedge clk);
    dec_direct_valid = 1'b0;
    repeat (4) @(negedge clk);
    if (codec_dec_seen != tag) fail("decoder header test lost lines");
    dec_direct = 1'b0;
  endtask

  // ------------------------------------------------------------------------------------------
  // Unit under test
  logic                   req_valid = 1'b0;
  logic                   req_ready;
  hot_req_t               req;
  logic       [      3:0] req_room;
  logic                   done_valid;
  req_done_t              done;
  logic                   upd_valid;
  logic                   upd_ready;
  entry_upd_t             upd;
  logic                   upd_rsp_valid = 1'b0;
  entry_upd_rsp_t         upd_rsp;
  logic                   wbuf_rd_valid;
  logic                   wbuf_rd_ready;
  logic           [  1:0] wbuf_rd_tenant;
  logic           [  5:0] wbuf_rd_idx;
  logic                   wbuf_rsp_valid = 1'b0;
  logic           [511:0] wbuf_rsp_data;
  logic           [ 63:0] wbuf_rsp_mask;
  logic                   rbuf_wr_valid;
  logic           [  1:0] rbuf_wr_tenant;
  logic           [  5:0] rbuf_wr_idx;
  logic           [511:0] rbuf_wr_data;
  logic           [  3:0] mem_rd_valid;
  logic           [  3:0] mem_rd_ready = '0;
  mem_req_t       [  3:0] mem_rd;
  logic                   mem_rdata_valid = 1'b0;
  mem_rdata_t             mem_rdata;
  logic           [  3:0] mem_wr_valid;
  logic           [  3:0] mem_wr_ready = '0;
  mem_req_t       [  3:0] mem_wr;
  logic                   mem_wdata_valid;
  logic                   mem_wdata_ready;
  mem_wdata_t             mem_wdata;
  logic                   mem_b_valid = 1'b0;
  mem_bresp_t             mem_b;
  logic                   idle;
  logic           [  3:0] cnt_hot_line_rd;
  logic           [  3:0] cnt_zero_line_rd;
  logic           [  3:0] cnt_err_memory;

  // Updates of this tenant, or of the tenants in the mask, are refused, as imc_xlat does while
  // their miss registers are busy. The first refused cycle of each tenant is kept, because its
  // commit head starts to wait then.
  int           block_upd_tenant = -1;
  bit   [  3:0] block_upd_mask = '0;
  logic         upd_refused;
  logic         upd_ready_eff;
  int           blocked_upd_cycles = 0;
  longint       first_refused[4] = '{-1, -1, -1, -1};
  int           done_by_tenant[4] = '{0, 0, 0, 0};
  int           max_latency[4] = '{0, 0, 0, 0};
  assign upd_refused = upd_valid &&
      (int'(upd.tenant) == block_upd_tenant || block_upd_mask[upd.tenant]);
  assign upd_ready_eff = upd_ready && !upd_refused;
  always @(posedge clk) begin
    if (rst_n && upd_refused) begin
      blocked_upd_cycles++;
      if (first_refused[upd.tenant] < 0) first_refused[upd.tenant] = cycle;
    end
  end

  // A tenant's room flag is the admission test of the cycle before, so an offer of a tenant that
  // is taken or refused in one cycle shows as that tenant's flag in the next. The flags are
  // clear in the first cycle after reset.
  bit       room_offer_seen = 0;
  int       room_offer_tenant;
  bit       room_offer_taken;
  int       room_checks = 0;
  int       room_refusals = 0;
  bit       room_rst_prev = 0;
  always @(posedge clk) begin
    if (rst_n && room_offer_seen) begin
      room_checks++;
      if (!room_offer_taken) room_refusals++;
      if (req_room[room_offer_tenant] != room_offer_taken)
        fail($sformatf("room flag of tenant %0d is %0d after an offer that was %0s",
                       room_offer_tenant, req_room[room_offer_tenant],
                       room_offer_taken ? "taken" : "refused"));
    end
    if (!rst_n && !room_rst_prev && req_room != '0) fail("room flags set in reset");
    room_rst_prev     = rst_n;
    room_offer_seen   = rst_n && req_valid;
    room_offer_tenant = int'(req.req.tenant);
    room_offer_taken  = req_ready;
  end

  imc_hot u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_req_valid       (req_valid),
      .o_req_ready       (req_ready),
      .i_req             (req),
      .o_req_room        (req_room),
      .o_done_valid      (done_valid),
      .o_done            (done),
      .o_upd_valid       (upd_valid),
      .i_upd_ready       (upd_ready_eff),
      .o_upd             (upd),
      .i_upd_rsp_valid   (upd_rsp_valid),
      .i_upd_rsp         (upd_rsp),
      .o_wbuf_rd_valid   (wbuf_rd_valid),
      .i_wbuf_rd_ready   (wbuf_rd_ready),
      .o_wbuf_rd_tenant  (wbuf_rd_tenant),
      .o_wbuf_rd_idx     (wbuf_rd_idx),
      .i_wbuf_rsp_valid  (wbuf_rsp_valid),
      .i_wbuf_rsp_data   (wbuf_rsp_data),
      .i_wbuf_rsp_mask   (wbuf_rsp_mask),
      .o_rbuf_wr_valid   (rbuf_wr_valid),
      .o_rbuf_wr_tenant  (rbuf_wr_tenant),
      .o_rbuf_wr_idx     (rbuf_wr_idx),
      .o_rbuf_wr_data    (rbuf_wr_data),
      .o_mem_rd_valid    (mem_rd_valid),
      .i_mem_rd_ready    (mem_rd_ready),
      .o_mem_rd          (mem_rd),
      .i_mem_rdata_valid (mem_rdata_valid),
      .i_mem_rdata       (mem_rdata),
      .o_mem_wr_valid    (mem_wr_valid),
      .i_mem_wr_ready    (mem_wr_ready),
      .o_mem_wr          (mem_wr),
      .o_mem_wdata_valid (mem_wdata_valid),
      .i_mem_wdata_ready (mem_wdata_ready),
      .o_mem_wdata       (mem_wdata),
      .i_mem_b_valid     (mem_b_valid),
      .i_mem_b           (mem_b),
      .o_idle            (idle),
      .o_cnt_hot_line_rd (cnt_hot_line_rd),
      .o_cnt_zero_line_rd(cnt_zero_line_rd),
      .o_cnt_err_memory  (cnt_err_memory)
  );

  // Backpressure and latency knobs
  int           ready_pct = 70;
  int           mem_lat_min = 4;
  int           mem_lat_max = 40;
  int           rdata_pct = 85;

  // ------------------------------------------------------------------------------------------
  // DRAM model: sparse beats, reads returned out of order and interleaved
  logic [511:0] dram                 [longint];
  bit           poison_rd            [longint];
  int           fail_b_tenant = -1;
  int           fail_upd_tenant = -1;

  int           upd_err_by_tag       [int];

  typedef struct {
    longint      addr;
    int          beats;
    int          next;
    longint      due;
    logic [15:0] ctx;
    bit          err;
    int          tenant;
  } rd_job_t;

  rd_job_t rd_jobs            [$];
  int      rd_beats_total = 0;

  function automatic logic [511:0] dram_read(input longint beat);
    return dram.exists(beat) ? dram[beat] : '0;
  endfunction

  // The port grants at most one read and one write per cycle, and picks the path at random
  // among those not refused. With weighted grants on, a channel gives its grant to the valid
  // path of the largest smooth weighted round-robin credit, as a port with weights 1 to 4 would.
  // Address ready figures of their own (ar_pct, aw_pct) leave the other channels at ready_pct.
  bit [3:0] rd_refuse = '0;
  bit [3:0] wr_refuse = '0;
  int       ar_pct = -1;
  int       aw_pct = -1;
  bit       weighted = 0;
  int       port_weight[4] = '{1, 2, 3, 4};
  longint   rd_credit[4] = '{0, 0, 0, 0};
  longint   wr_credit[4] = '{0, 0, 0, 0};
  longint   rd_grant_beats[4] = '{0, 0, 0, 0};
  longint   wr_grant_beats[4] = '{0, 0, 0, 0};
  longint   rd_valid_cycles[4] = '{0, 0, 0, 0};
  longint   wr_valid_cycles[4] = '{0, 0, 0, 0};
  longint   share_cycles = 0;
  bit       share_count = 0;

  function automatic logic [3:0] pick_path(input logic [3:0] allowed);
    int list[$];
    for (int t = 0; t < 4; t++) if (allowed[t]) list.push_back(t);
    if (list.size() == 0) return '0;
    return 4'(1) << list[$urandom_range(0, list.size() - 1)];
  endfunction

  function automatic logic [3:0] weighted_pick(input logic [3:0] live, input longint credit[4]);
    automatic int best = -1;
    for (int t = 0; t < 4; t++)
    if (live[t] && (best < 0 || credit[t] + port_weight[t] > credit[best] + port_weight[best]))
      best = t;
    return (best < 0) ? '0 : 4'(1) << best;
  endfunction

  // A grant moves the weights of every valid path over to those paths, out of the winner
  function automatic void charge(ref longint credit[4], input logic [3:0] valid, input int winner);
    for (int v = 0; v < 4; v++) begin
      if (valid[v]) begin
        credit[v] += port_weight[v];
        credit[winner] -= port_weight[v];
      end
    end
  endfunction

  function automatic bit addr_ready(input int pct);
    return $urandom_range(0, 99) < (pct < 0 ? ready_pct : pct);
  endfunction

  always @(posedge clk) begin
    automatic logic [3:0] rd_pick = '0;
    automatic logic [3:0] rd_live = mem_rd_valid & ~(mem_rd_valid & mem_rd_ready) & ~rd_refuse;
    if (weighted) begin
      if (rd_live != '0 && addr_ready(ar_pct)) rd_pick = weighted_pick(rd_live, rd_credit);
    end else if (addr_ready(ar_pct)) begin
      rd_pick = pick_path(rd_live);
    end
    mem_rd_ready <= rd_pick;
  end

  always @(posedge clk) begin
    if (rst_n && share_count) begin
      share_cycles++;
      for (int t = 0; t < 4; t++) begin
        if (mem_rd_valid[t]) rd_valid_cycles[t]++;
        if (mem_wr_valid[t]) wr_valid_cycles[t]++;
      end
    end
    for (int t = 0; t < 4; t++) begin
      if (rst_n && mem_rd_valid[t] && mem_rd[t].tenant != TENANT_W'(t))
        fail($sformatf("read path %0d carries tenant %0d", t, mem_rd[t].tenant));
      if (rst_n && mem_wr_valid[t] && mem_wr[t].tenant != TENANT_W'(t))
        fail($sformatf("write path %0d carries tenant %0d", t, mem_wr[t].tenant));
      if (rst_n && mem_rd_valid[t] && mem_rd_ready[t]) begin
        rd_job_t j;
        j.addr  = longint'(mem_rd[t].addr) >> 6;
        j.beats = int'(mem_rd[t].len) + 1;
        j.next  = 0;
        j.due   = cycle + $urandom_range(mem_lat_min, mem_lat_max);
        j.ctx   = mem_rd[t].ctx;
        j.err   = 0;
        j.tenant = t;
        if (mem_rd[t].mclass != CLASS_DATA || mem_rd[t].bg) fail("read class or background flag");
        rd_jobs.push_back(j);
        rd_beats_total += j.beats;
        if (share_count) rd_grant_beats[t] += j.beats;
        if (weighted) charge(rd_credit, mem_rd_valid, t);
      end
    end
  end

  always @(posedge clk) begin
    mem_rdata_valid <= 1'b0;
    if (rst_n && rd_jobs.size() != 0 && $urandom_range(0, 99) < rdata_pct) begin
      automatic int ready_idx[$];
      foreach (rd_jobs[k]) if (rd_jobs[k].due <= cycle) ready_idx.push_back(k);
      if (ready_idx.size() != 0) begin
        automatic int k = ready_idx[$urandom_range(0, ready_idx.size()-1)];
        automatic longint beat = rd_jobs[k].addr + rd_jobs[k].next;
        mem_rdata_valid <= 1'b1;
        mem_rdata.ctx   <= rd_jobs[k].ctx;
        mem_rdata.beat  <= MEM_LEN_W'(rd_jobs[k].next);
        mem_rdata.last  <= (rd_jobs[k].next == rd_jobs[k].beats - 1);
        mem_rdata.resp  <= poison_rd.exists(beat) ? RESP_SLVERR : RESP_OKAY;
        mem_rdata.data  <= dram_read(beat);
        rd_jobs[k].next++;
        if (rd_jobs[k].next == rd_jobs[k].beats) rd_jobs.delete(k);
      end
    end
  end

  // Writes: request, then beats in order; B after a delay
  typedef struct {
    longint      addr;
    int          beats;
    int          next;
    logic [15:0] ctx;
    int          tenant;
    longint      granted;
  } wr_job_t;

  wr_job_t wr_jobs[$];
  typedef struct {
    longint due;
    logic [15:0] ctx;
    bit err;
  } b_job_t;
  b_job_t b_jobs[$];
  int wr_bursts = 0;
  int wr_beats = 0;
  int wr_bursts_tenant[4] = '{0, 0, 0, 0};
  int wr_short_tenant[4] = '{0, 0, 0, 0};
  int wr_beats_tenant[4] = '{0, 0, 0, 0};
  // W ready in percent of cycles, or the address channel's figure when negative
  int wdata_pct = -1;
  bit wr_hold = 0;
  // A write path whose ready is held high, valid or not, so its bursts are granted in their
  // first valid cycle
  int wr_ready_early = -1;
  // W beats taken while the log is on, with their DRAM beat and cycle
  typedef struct {
    longint       beat;
    logic [511:0] data;
    logic [63:0]  strb;
    longint       at;
  } w_beat_t;
  bit      w_log_on = 0;
  w_beat_t w_log[$];

  // W beats must follow the order of the write grants, which wr_jobs keeps. A beat that
  // belonged to another burst lands on the wrong address and shows up in the page checks.
  always @(posedge clk) begin
    automatic logic [3:0] wr_live = mem_wr_valid & ~(mem_wr_valid & mem_wr_ready) & ~wr_refuse;
    if (wr_ready_early >= 0) mem_wr_ready <= 4'(1) << wr_ready_early;
    else if (weighted) mem_wr_ready <= (wr_live != '0 && addr_ready(aw_pct) && !wr_hold) ?
        weighted_pick(wr_live, wr_credit) : '0;
    else mem_wr_ready <= (addr_ready(aw_pct) && !wr_hold) ? pick_path(wr_live) : '0;
    mem_wdata_ready <= ($urandom_range(0, 99) < (wdata_pct < 0 ? ready_pct : wdata_pct));
  end

  always @(posedge clk) begin
    if ($countones(mem_wr_valid & mem_wr_ready) > 1) fail("two write grants in one cycle");
    for (int t = 0; t < 4; t++) begin
      if (rst_n && mem_wr_valid[t] && mem_wr_ready[t]) begin
        wr_job_t j;
        j.addr    = longint'(mem_wr[t].addr) >> 6;
        j.beats   = int'(mem_wr[t].len) + 1;
        j.next    = 0;
        j.ctx     = mem_wr[t].ctx;
        j.tenant  = t;
        j.granted = cycle;
        if (j.beats > 4) fail("write burst over four beats");
        wr_jobs.push_back(j);
        wr_bursts++;
        wr_bursts_tenant[t]++;
        if (j.beats < 4) wr_short_tenant[t]++;
        if (share_count) wr_grant_beats[t] += j.beats;
        if (weighted) charge(wr_credit, mem_wr_valid, t);
      end
    end
    if (rst_n && mem_wdata_valid && mem_wdata_ready) begin
      if (wr_jobs.size() == 0) begin
        fail("write beat without a request");
      end else begin
        automatic longint beat = wr_jobs[0].addr + wr_jobs[0].next;
        automatic logic [511:0] old = dram_read(beat);
        for (int k = 0; k < 64; k++) if (mem_wdata.strb[k]) old[8*k+:8] = mem_wdata.data[8*k+:8];
        dram[beat] = old;
        if (w_log_on) w_log.push_back('{beat, mem_wdata.data, mem_wdata.strb, cycle});
        wr_beats++;
        wr_beats_tenant[wr_jobs[0].tenant]++;
        wr_jobs[0].next++;
        if (mem_wdata.last != (wr_jobs[0].next == wr_jobs[0].beats)) fail("write last flag");
        if (wr_jobs[0].next == wr_jobs[0].beats) begin
          b_job_t b;
          b.due = cycle + $urandom_range(2, 30);
          b.ctx = wr_jobs[0].ctx;
          b.err = (wr_jobs[0].tenant == fail_b_tenant);
          b_jobs.push_back(b);
          void'(wr_jobs.pop_front());
        end
      end
    end
  end

  always @(posedge clk) begin
    mem_b_valid <= 1'b0;
    if (rst_n && b_jobs.size() != 0) begin
      automatic int pick = $urandom_range(0, b_jobs.size() - 1);
      if (b_jobs[pick].due <= cycle) begin
        mem_b_valid <= 1'b1;
        mem_b.ctx   <= b_jobs[pick].ctx;
        mem_b.resp  <= b_jobs[pick].err ? RESP_SLVERR : RESP_OKAY;
        b_jobs.delete(pick);
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Entry model with atomic field updates
  entry_t entries[int];
  typedef struct {
    longint due;
    entry_upd_rsp_t rsp;
  } upd_job_t;
  upd_job_t upd_jobs[$];
  int upd_count[4];

  always @(posedge clk) upd_ready <= ($urandom_range(0, 99) < ready_pct);

  always @(posedge clk) begin
    if (rst_n && upd_valid && upd_ready_eff) begin
      upd_job_t j;
      automatic entry_t e = entries[int'(upd.hpn)];
      j.due = cycle + $urandom_range(1, 12);
      j.rsp = '0;
      j.rsp.tag = upd.tag;
      upd_count[int'(upd.op)]++;
      // A failed update leaves the entry as it was
      if (int'(upd.tenant) == fail_upd_tenant) begin
        j.rsp.err = 1'b1;
        upd_err_by_tag[int'(upd.tag)]++;
      end
      if (!j.rsp.err)
        case (upd.op)
          UPD_SET_ZERO: e.zero_map[upd.line] = 1'b1;
          UPD_CLR_ZERO: e.zero_map[upd.line] = 1'b0;
          UPD_CLAIM_EXC: begin
            automatic int found = -1;
            for (int k = 0; k < int'(e.layout.hot.exc_count); k++)
            if (e.layout.hot.exc_line[k] == upd.line) found = k;
            if (found >= 0) begin
              j.rsp.exc_idx = EXC_W'(found);
              e.zero_map[upd.line] = 1'b0;
            end else if (e.layout.hot.exc_count < e.layout.hot.exc_cap) begin
              j.rsp.exc_idx = EXC_W'(e.layout.hot.exc_count);
              e.layout.hot.exc_line[e.layout.hot.exc_count] = upd.line;
              e.layout.hot.exc_count++;
              e.zero_map[upd.line] = 1'b0;
            end else begin
              j.rsp.overflow = 1'b1;
            end
          end
          default: fail("unexpected whole-entry update");
        endcase
      if (!j.rsp.err) entries[int'(upd.hpn)] = e;
      upd_jobs.push_back(j);
    end
  end

  always @(posedge clk) begin
    upd_rsp_valid <= 1'b0;
    if (rst_n && upd_jobs.size() != 0) begin
      automatic int pick = $urandom_range(0, upd_jobs.size() - 1);
      if (upd_jobs[pick].due <= cycle) begin
        upd_rsp_valid <= 1'b1;
        upd_rsp       <= upd_jobs[pick].rsp;
        upd_jobs.delete(pick);
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Write and read buffers, 64 lines per tenant
  logic [511:0] wbuf_data   [4][64];
  logic [ 63:0] wbuf_mask   [4][64];
  logic [511:0] rbuf        [4][64];
  bit           rbuf_written[4][64];
  typedef struct {
    longint due;
    int tenant;
    int idx;
  } wbuf_job_t;
  wbuf_job_t wbuf_jobs[$];

  always @(posedge clk) wbuf_rd_ready <= ($urandom_range(0, 99) < ready_pct);

  always @(posedge clk) begin
    wbuf_rsp_valid <= 1'b0;
    if (rst_n && wbuf_rd_valid && wbuf_rd_ready) begin
      wbuf_job_t j;
      j.due    = cycle + 2;
      j.tenant = int'(wbuf_rd_tenant);
      j.idx    = int'(wbuf_rd_idx);
      wbuf_jobs.push_back(j);
    end
    if (rst_n && wbuf_jobs.size() != 0 && wbuf_jobs[0].due <= cycle) begin
      wbuf_rsp_valid <= 1'b1;
      wbuf_rsp_data  <= wbuf_data[wbuf_jobs[0].tenant][wbuf_jobs[0].idx];
      wbuf_rsp_mask  <= wbuf_mask[wbuf_jobs[0].tenant][wbuf_jobs[0].idx];
      void'(wbuf_jobs.pop_front());
    end
  end

  always @(posedge clk) begin
    if (rst_n && rbuf_wr_valid) begin
      rbuf[rbuf_wr_tenant][rbuf_wr_idx] = rbuf_wr_data;
      rbuf_written[rbuf_wr_tenant][rbuf_wr_idx] = 1'b1;
    end
  end

  // Counters
  int hot_lines_seen [4];
  int zero_lines_seen[4];
  int err_memory_seen[4];
  int hot_lines_want [4];
  int zero_lines_want[4];
  int err_memory_want[4];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int t = 0; t < 4; t++) begin
        hot_lines_seen[t] += cnt_hot_line_rd[t];
        zero_lines_seen[t] += cnt_zero_line_rd[t];
        err_memory_seen[t] += cnt_err_memory[t];
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Page store: reference contents per HPN and DRAM layout building
  localparam int NUM_PAGES = 24;
  logic   [511:0] page_lines            [NUM_PAGES+1][64];
  longint         next_chunk = 64'h1000;

  function automatic int page_tenant(input int hpn);
    return hpn % 4;
  endfunction

  // Lay a page out in DRAM from its reference contents, with spare exception room
  function automatic void build_page(input int hpn, input bit spare);
    layout_t lay;
    automatic entry_t e = '0;
    logic [511:0] lines[64];
    int s;
    longint chunk;
    for (int i = 0; i < 64; i++) lines[i] = page_lines[hpn][i];
    lay = choose_layout(lines);
    if (lay.all_zero) begin
      entries[hpn] = '0;
      return;
    end
    s = model_slot_bytes(lay.size_code);
    // A spare class leaves room for claims
    if (spare && lay.chunk_class < 6) begin
      lay.chunk_class++;
      lay.cap = ((64 << lay.chunk_class) - 64 * s) / 64;
      if (lay.cap > 8) lay.cap = 8;
    end
    chunk = next_chunk;
    next_chunk += 64;
    e.ptype = PAGE_HOT;
    e.owner = 2'(page_tenant(hpn));
    e.layout.hot.chunk_ptr = CHUNK_PTR_W'(chunk);
    e.layout.hot.chunk_class = chunk_class_e'(lay.chunk_class);
    e.layout.hot.slot_size = slot_size_e'(lay.size_code);
    e.layout.hot.exc_cap = EXC_COUNT_W'(lay.cap);
    e.layout.hot.exc_count = EXC_COUNT_W'(lay.exc.size());
    foreach (lay.exc[k]) e.layout.hot.exc_line[k] = LINE_W'(lay.exc[k]);
    // Scribble over the chunk first so stale bytes show up
    for (int b = 0; b < 64; b++) dram[chunk+b] = {16{$urandom()}};
    for (int i = 0; i < 64; i++) begin
      automatic enc_result_t m = encode(lines[i]);
      automatic bit is_exc = 0;
      foreach (lay.exc[k]) begin
        if (lay.exc[k] == i) begin
          is_exc = 1;
          dram[chunk+s+k] = lines[i];
        end
      end
      if (m.zero) e.zero_map[i] = 1'b1;
      else if (!is_exc && s != 0) begin
        automatic longint beat = chunk + (i * s) / 64;
        automatic int off = (i * s) % 64;
        automatic logic [511:0] old = dram_read(beat);
        if (s == 64) old = lines[i];
        else for (int k = 0; k < s; k++) old[8*(off+k)+:8] = m.image[k];
        dram[beat] = old;
      end
    end
    entries[hpn] = e;
  endfunction

  // Decode a page from DRAM through the entry model
  function automatic bit read_page_line(input int hpn, input int i, output logic [511:0] line);
    automatic entry_t e = entries[hpn];
    automatic int s = model_slot_bytes(int'(e.layout.hot.slot_size));
    automatic longint chunk = longint'(e.layout.hot.chunk_ptr);
    line = '0;
    if (e.ptype == PAGE_ZERO || e.zero_map[i]) return 0;
    for (int k = 0; k < int'(e.layout.hot.exc_count); k++)
    if (e.layout.hot.exc_line[k] == LINE_W'(i)) begin
      line = dram_read(chunk + s + k);
      return 0;
    end
    begin
      automatic line_bytes_t b = to_bytes(dram_read(chunk + (i * s) / 64));
      line_bytes_t slot;
      foreach (slot[k]) slot[k] = 0;
      for (int k = 0; k < s; k++) slot[k] = b[(i*s)%64+k];
      return decode(slot, s, line);
    end
  endfunction

  // Lines in skip belong to writes still in flight or waiting for a rewrite
  function automatic void check_page(input int hpn, input string what, input bit [63:0] skip);
    for (int i = 0; i < 64; i++) begin
      logic [511:0] line;
      if (skip[i]) continue;
      if (read_page_line(hpn, i, line))
        fail($sformatf("%s: page %0d line %0d does not decode", what, hpn, i));
      else if (line !== page_lines[hpn][i])
        fail($sformatf(
             "%s: page %0d line %0d holds %h want %h", what, hpn, i, line, page_lines[hpn][i]));
    end
  endfunction

  // Page content profiles: which line kinds a page is made of
  function automatic logic [511:0] profile_line(input int profile);
    case (profile)
      0: return gen_line($urandom_range(0, 3) == 0 ? 0 : 1);
      1: return gen_line($urandom_range(0, 2));
      2: return gen_line($urandom_range(0, 5));
      3: return gen_line($urandom_range(0, 9) < 8 ? 0 : 6);
      6: return gen_line(1);
      7: return gen_line(6);
      default: return gen_line($urandom_range(0, 10));
    endcase
  endfunction

  function automatic void fill_page(input int hpn, input int profile, input bit spare);
    for (int i = 0; i < 64; i++) page_lines[hpn][i] = profile_line(profile);
    if (profile == 5) for (int i = 0; i < 64; i++) page_lines[hpn][i] = '0;
    // A few raw lines and zeros elsewhere give a page of 0 B slots
    if (profile == 3) begin
      for (int i = 0; i < 64; i++) page_lines[hpn][i] = '0;
      for (int n = $urandom_range(1, 6); n > 0; n--)
      page_lines[hpn][$urandom_range(0, 63)] = gen_line(6);
    end
    build_page(hpn, spare);
  endfunction

  // ------------------------------------------------------------------------------------------
  // Request driver and completion checks
  typedef struct {
    hot_req_t     r;
    int           hpn;
    int           tenant;
    int           nlines;
    bit           expect_err;
    bit           expect_mem_err;
    bit           cold;
    bit           lookup_err;
    logic [511:0] merged[64];
    bit           merged_zero_all;
    longint       start;
  } pending_t;

  pending_t         pend                       [int];  // by tracker tag
  // Cycles a request is offered before it is withdrawn, 0 for no limit
  int               submit_patience = 0;
  // Requests in flight per page, as line masks. Requests on one page run side by side
  // unless their lines overlap and one is a write, as the page lock table allows.
  bit       [ 63:0] busy_rd                    [NUM_PAGES+1];
  // Reads may overlap, so a line stays busy until the last read on it finishes
  int               readers                    [NUM_PAGES+1]            [64];
  bit       [ 63:0] busy_wr                    [NUM_PAGES+1];
  bit               frozen                     [NUM_PAGES+1];
  bit       [ 63:0] future_valid               [NUM_PAGES+1];
  logic     [511:0] future_lines               [NUM_PAGES+1]            [64];
  // Each tenant has a read and a write buffer of 64 lines, as the ingress has
  bit       [ 63:0] buf_busy                   [          4][2];
  int               next_tag = 0;
  int               reset_epoch = 0;
  int               rewrites = 0;
  int               shared_page_starts = 0;
  int               completed = 0;
  int               park_count                 [          4];
  int               resp_err_count = 0;
  longint           read_latency_min = 1 << 30;

  function automatic void mark_reads(input int hpn, input int first, input int last,
                                    input int step);
    for (int i = first; i <= last; i++) begin
      readers[hpn][i] += step;
      busy_rd[hpn][i] = (readers[hpn][i] != 0);
    end
  endfunction

  // Allocate n contiguous lines of a tenant's read or write buffer, modulo 64
  function automatic int alloc_buf(input int tenant, input bit write, input int n);
    for (int base = 0; base < 64; base++) begin
      automatic bit ok = 1;
      for (int k = 0; k < n; k++) if (buf_busy[tenant][write][(base+k)%64]) ok = 0;
      if (ok) begin
        for (int k = 0; k < n; k++) buf_busy[tenant][write][(base+k)%64] = 1'b1;
        return base;
      end
    end
    return -1;
  endfunction

  // Submit one request; returns 0 if the page or buffers are busy
  // With zero_head, the first line of a write turns a page line that is not zero into a zero
  // line, or a zero line into a raw one, with every strobe set, so it always needs a zero-bit
  // update before it can be applied.
  task automatic submit(input int hpn, input bit write, input int first, input int last,
                        input int mask_mode, input int data_profile, input bit lookup_err,
                        output bit ok, input bit zero_head = 0);
    pending_t p;
    int base;
    automatic int tenant = page_tenant(hpn);
    automatic int epoch = reset_epoch;
    automatic int hot_start = hot_lines_want[tenant];
    automatic int zero_start = zero_lines_want[tenant];
    automatic int err_start = err_memory_want[tenant];
    automatic int shared_start = shared_page_starts;
    int hot_added, zero_added, err_added, shared_added;
    automatic int tag;
    automatic int waited = 0;
    automatic bit refused = 0;
    ok = 0;
    if (frozen[hpn]) return;
    if (((write ? (busy_rd[hpn] | busy_wr[hpn]) : busy_wr[hpn]) & line_mask(first, last)) != 0)
      return;
    // Tags are tracker numbers, and the ingress never reuses one still in use
    for (int tries = 0; tries < 96 && pend.exists(next_tag); tries++) next_tag = (next_tag + 1) % 96;
    if (pend.exists(next_tag)) return;
    base = alloc_buf(tenant, write, last - first + 1);
    if (base < 0) return;
    ok = 1;
    if ((busy_rd[hpn] | busy_wr[hpn]) != 0) shared_page_starts++;
    if (write) busy_wr[hpn] |= line_mask(first, last);
    else mark_reads(hpn, first, last, 1);
    p.hpn = hpn;
    p.tenant = tenant;
    p.nlines = last - first + 1;
    p.lookup_err = lookup_err;
    p.r = '0;
    p.r.req.tag = TRK_W'(next_tag);
    p.r.req.tenant = 2'(tenant);
    p.r.req.write = write;
    p.r.req.hpn = HPN_W'(hpn);
    p.r.req.first_line = LINE_W'(first);
    p.r.req.last_line = LINE_W'(last);
    p.r.req.buf_base = BUF_W'(base);
    p.r.err = lookup_err;
    p.r.entry = entries.exists(hpn) ? entries[hpn] : '0;
    p.cold = (p.r.entry.ptype == PAGE_COLD);
    // A lookup error is a failed entry fill, so a memory error
    p.expect_err = lookup_err;
    p.expect_mem_err = lookup_err;
    p.start = cycle;
    p.merged_zero_all = 1;
    for (int i = first; i <= last; i++) begin
      automatic int idx = (base + i - first) % 64;
      if (write) begin
        automatic logic [511:0] data = profile_line(data_profile);
        logic [63:0] mask;
        case (mask_mode)
          0: mask = '1;
          1: mask = ($urandom_range(0, 1) != 0) ? '1 : {$urandom(), $urandom()};
          2: mask = {$urandom(), $urandom()};
          default: begin
            // Contiguous byte range, as a narrow or unaligned burst would leave it
            automatic int lo = $urandom_range(0, 63);
            automatic int hi = $urandom_range(lo, 63);
            mask = '0;
            for (int k = lo; k <= hi; k++) mask[k] = 1'b1;
          end
        endcase
        if (zero_head && i == first) begin
          data = (page_lines[hpn][i] == '0) ? gen_line(6) : '0;
          mask = '1;
        end
        wbuf_data[tenant][idx] = data;
        wbuf_mask[tenant][idx] = mask;
        p.merged[i] = page_lines[hpn][i];
        for (int k = 0; k < 64; k++) if (mask[k]) p.merged[i][8*k+:8] = data[8*k+:8];
        if (p.merged[i] != '0) p.merged_zero_all = 0;
      end else begin
        rbuf_written[tenant][idx] = 0;
        rbuf[tenant][idx] = 'x;
        if (!lookup_err && !p.cold) begin
          logic [511:0] probe;
          automatic bit stored = 0;
          automatic entry_t e = p.r.entry;
          if (e.ptype == PAGE_HOT && !e.zero_map[i]) begin
            stored = 1;
            if (read_page_line(hpn, i, probe)) p.expect_err = 1;
            for (int k = 0; k < int'(e.layout.hot.exc_count); k++)
            if (e.layout.hot.exc_line[k] == LINE_W'(i) && poison_rd.exists(
                    longint'(e.layout.hot.chunk_ptr) + model_slot_bytes(
                        int'(e.layout.hot.slot_size)) + k
                )) begin
              p.expect_err = 1;
              p.expect_mem_err = 1;
            end
          end
          if (stored && e.layout.hot.slot_size != SLOT_0 && poison_rd.exists(
                  longint'(e.layout.hot.chunk_ptr) + (i * model_slot_bytes(
                      int'(e.layout.hot.slot_size))) / 64
              )) begin
            automatic bit is_exc = 0;
            for (int k = 0; k < int'(e.layout.hot.exc_count); k++)
            if (e.layout.hot.exc_line[k] == LINE_W'(i)) is_exc = 1;
            if (!is_exc) begin
              p.expect_err = 1;
              p.expect_mem_err = 1;
            end
          end
          if (stored) hot_lines_want[tenant]++;
          else zero_lines_want[tenant]++;
        end
      end
    end
    upd_err_by_tag[next_tag] = 0;
    if (write && !lookup_err && p.r.entry.ptype == PAGE_HOT) begin
      automatic entry_t e = p.r.entry;
      automatic int s = model_slot_bytes(int'(e.layout.hot.slot_size));
      for (int i = first; i <= last; i++) begin
        automatic longint beat = longint'(e.layout.hot.chunk_ptr) + (i * s) / 64;
        if (e.zero_map[i] || wbuf_mask[tenant][(base+i-first)%64] == '1) continue;
        for (int k = 0; k < int'(e.layout.hot.exc_count); k++)
        if (e.layout.hot.exc_line[k] == LINE_W'(i)) beat = longint'(e.layout.hot.chunk_ptr) + s + k;
        if (poison_rd.exists(beat)) begin
          p.expect_err = 1;
          p.expect_mem_err = 1;
        end
      end
    end
    if (write && fail_b_tenant == tenant) begin
      p.expect_err = 1;
      p.expect_mem_err = 1;
    end
    if (p.expect_mem_err) err_memory_want[tenant]++;
    if (epoch != reset_epoch) return;
    // Counts this request added, taken back if it is withdrawn
    hot_added    = hot_lines_want[tenant] - hot_start;
    zero_added   = zero_lines_want[tenant] - zero_start;
    err_added    = err_memory_want[tenant] - err_start;
    shared_added = shared_page_starts - shared_start;
    tag = next_tag;
    pend[tag] = p;
    next_tag = (next_tag + 1) % 96;
    @(negedge clk);
    req_valid = 1'b1;
    req = p.r;
    forever begin
      @(posedge clk);
      waited++;
      if (req_ready || epoch != reset_epoch) break;
      if (submit_patience > 0 && waited >= submit_patience) begin
        refused = 1;
        break;
      end
    end
    @(negedge clk);
    if (epoch == reset_epoch) req_valid = 1'b0;
    if (!refused) return;

    // Withdrawn, as imc_xlat offers another answer when the unit refuses one
    ok = 0;
    if (write) busy_wr[hpn] &= ~line_mask(first, last);
    else mark_reads(hpn, first, last, -1);
    for (int k = 0; k < p.nlines; k++) buf_busy[tenant][write][(base+k)%64] = 1'b0;
    hot_lines_want[tenant]  -= hot_added;
    zero_lines_want[tenant] -= zero_added;
    err_memory_want[tenant] -= err_added;
    shared_page_starts      -= shared_added;
    pend.delete(tag);
  endtask

  function automatic bit [63:0] line_mask(input int first, input int last);
    bit [63:0] m = '0;
    for (int i = first; i <= last; i++) m[i] = 1'b1;
    return m;
  endfunction

  // Park lines for the rewrite, which runs once nothing else is in flight on the page
  function automatic void park(input pending_t p, input int from_line);
    for (int i = from_line; i <= int'(p.r.req.last_line); i++) begin
      future_lines[p.hpn][i] = p.merged[i];
      future_valid[p.hpn][i] = 1'b1;
    end
    frozen[p.hpn] = 1'b1;
  endfunction

  // Rewrite a page as the migration engine would: merge the parked lines, lay it out again
  function automatic void migrate(input int hpn);
    for (int i = 0; i < 64; i++)
    if (future_valid[hpn][i]) page_lines[hpn][i] = future_lines[hpn][i];
    future_valid[hpn] = '0;
    frozen[hpn] = 1'b0;
    build_page(hpn, $urandom_range(0, 1));
    check_page(hpn, "after rewrite", '0);
    rewrites++;
  endfunction

  always @(posedge clk) begin
    if (rst_n && done_valid) begin
      automatic int tag = int'(done.tag);
      if (!pend.exists(tag)) begin
        fail($sformatf("completion for unknown tag %0d", tag));
      end else begin
        automatic pending_t p = pend[tag];
        automatic int first = int'(p.r.req.first_line);
        automatic int last = int'(p.r.req.last_line);
        automatic bit upd_err = upd_err_by_tag.exists(tag) && upd_err_by_tag[tag] != 0;
        automatic axi_resp_e want_resp = (p.expect_err || upd_err) ? RESP_SLVERR : RESP_OKAY;
        if (upd_err && !p.expect_mem_err) err_memory_want[p.tenant]++;
        completed++;
        done_by_tenant[p.tenant]++;
        if (int'(cycle - p.start) > max_latency[p.tenant])
          max_latency[p.tenant] = int'(cycle - p.start);
        if (p.r.req.write) busy_wr[p.hpn] &= ~line_mask(first, last);
        else mark_reads(p.hpn, first, last, -1);
        if (done.resp == RESP_SLVERR) resp_err_count++;
        park_count[int'(done.park)]++;
        if (p.lookup_err) begin
          if (done.resp != RESP_SLVERR || done.park != PARK_NONE) fail("lookup error not SLVERR");
        end else if (p.cold) begin
          if (done.resp != RESP_OKAY || done.park != PARK_COLD || int'(done.park_line) != first)
            fail("cold page not parked");
        end else if (!p.r.req.write) begin
          if (done.resp != want_resp || done.park != PARK_NONE)
            fail($sformatf(
                 "read tag %0d page %0d: resp %0d park %0d, want resp %0d",
                 tag,
                 p.hpn,
                 done.resp,
                 done.park,
                 want_resp
                 ));
          if (!p.expect_err) begin
            for (int i = first; i <= last; i++) begin
              automatic int idx = (int'(p.r.req.buf_base) + i - first) % 64;
              if (!rbuf_written[p.tenant][idx] || rbuf[p.tenant][idx] !== page_lines[p.hpn][i])
                fail($sformatf(
                     "read tag %0d page %0d line %0d: got %h want %h",
                     tag,
                     p.hpn,
                     i,
                     rbuf[p.tenant][idx],
                     page_lines[p.hpn][i]
                     ));
            end
            if (p.nlines == 1 && cycle - p.start < read_latency_min)
              read_latency_min = cycle - p.start;
          end
        end else if (p.r.entry.ptype == PAGE_ZERO) begin
          if (p.merged_zero_all) begin
            if (done.resp != RESP_OKAY || done.park != PARK_NONE) fail("zero write to zero page");
          end else begin
            if (done.resp != RESP_OKAY || done.park != PARK_ZERO_WR || int'(done.park_line) != first)
              fail("nonzero write to zero page not parked");
            park(p, first);
          end
        end else begin
          if (done.resp != want_resp)
            fail($sformatf(
                 "write tag %0d page %0d resp %0d want %0d", tag, p.hpn, done.resp, want_resp));
          if (done.resp == RESP_SLVERR) begin
            // A failed write leaves each of its lines old or new
            for (int i = first; i <= last; i++) begin
              logic [511:0] line;
              if (read_page_line(p.hpn, i, line))
                fail($sformatf(
                     "failed write tag %0d page %0d line %0d does not decode", tag, p.hpn, i));
              else if (line === p.merged[i]) page_lines[p.hpn][i] = line;
              else if (line !== page_lines[p.hpn][i])
                fail($sformatf(
                     "failed write tag %0d page %0d line %0d neither old nor new", tag, p.hpn, i));
            end
            if (done.park != PARK_NONE) fail("failed write parked");
            check_page(p.hpn, $sformatf("after failed write tag %0d", tag),
                       busy_wr[p.hpn] | future_valid[p.hpn]);
          end else if (done.park == PARK_OVERFLOW) begin
            automatic int l = int'(done.park_line);
            automatic entry_t e = entries[p.hpn];
            if (p.expect_err) fail("overflow park on a failed write");
            if (l < first || l > last) fail("overflow line outside the request");
            if (e.layout.hot.exc_count != e.layout.hot.exc_cap)
              fail("overflow with exceptions free");
            for (int i = first; i < l; i++) page_lines[p.hpn][i] = p.merged[i];
            // Lines from the parked one on may hold old or new data until the rewrite
            for (int i = 0; i < 64; i++) begin
              logic [511:0] line;
              if ((i >= l && i <= last) || busy_wr[p.hpn][i] || future_valid[p.hpn][i]) continue;
              if (read_page_line(p.hpn, i, line) || line !== page_lines[p.hpn][i])
                fail($sformatf(
                     "overflow tag %0d page %0d line %0d wrong before rewrite", tag, p.hpn, i));
            end
            park(p, l);
          end else if (done.park != PARK_NONE) begin
            fail($sformatf("write parked with reason %0d", done.park));
          end else begin
            for (int i = first; i <= last; i++) page_lines[p.hpn][i] = p.merged[i];
            check_page(p.hpn, $sformatf("after write tag %0d", tag),
                       busy_wr[p.hpn] | future_valid[p.hpn]);
          end
        end
        for (int k = 0; k < p.nlines; k++)
        buf_busy[p.tenant][p.r.req.write][(int'(p.r.req.buf_base)+k)%64] = 1'b0;
        if (frozen[p.hpn] && busy_rd[p.hpn] == '0 && busy_wr[p.hpn] == '0) migrate(p.hpn);
        pend.delete(tag);
      end
    end
  end

  task automatic wait_idle();
    automatic int guard = 0;
    while (pend.size() != 0 || !idle) begin
      @(posedge clk);
      guard++;
      if (guard > 50000) begin
        fail($sformatf("hang: %0d requests pending", pend.size()));
        return;
      end
    end
  endtask

  // Random traffic over the page set
  task automatic traffic(input int count, input int write_pct, input int mask_mode_max);
    automatic int epoch = reset_epoch;
    for (int n = 0; n < count && epoch == reset_epoch; n++) begin
      automatic bit ok = 0;
      automatic int tries = 0;
      while (!ok && epoch == reset_epoch) begin
        automatic int hpn = $urandom_range(0, NUM_PAGES - 1);
        automatic int first = $urandom_range(0, 63);
        automatic
        int
        last = ($urandom_range(
            0, 3
        ) == 0) ? 63 : $urandom_range(
            first, (first + 15 > 63) ? 63 : first + 15
        );
        automatic bit write = ($urandom_range(0, 99) < write_pct);
        if (last < first) last = first;
        submit(hpn, write, first, last, $urandom_range(0, mask_mode_max), $urandom_range(0, 4), 0,
               ok);
        if (!ok) begin
          @(posedge clk);
          tries++;
        end
      end
    end
  endtask

  int resets_done = 0;

  // Streaming rate: first to last line at the read buffer, first buffer read to last W beat
  bit rate = 0;
  longint r_first, r_last, w_first, w_last;
  int r_lines, w_beats;

  always @(posedge clk) begin
    if (rate) begin
      if (rbuf_wr_valid) begin
        if (r_lines == 0) r_first = cycle;
        r_last = cycle;
        r_lines++;
      end
      if (wbuf_rd_valid && wbuf_rd_ready && w_first == 0) w_first = cycle;
      if (mem_wdata_valid && mem_wdata_ready) begin
        w_last = cycle;
        w_beats++;
      end
    end
  end

  task automatic measure_rate(input int size_code);
    bit ok;
    for (int hpn = 0; hpn < NUM_PAGES; hpn++) begin
      if (entries[hpn].ptype == PAGE_HOT && int'(entries[hpn].layout.hot.slot_size) == size_code) begin
        r_lines = 0;
        w_beats = 0;
        w_first = 0;
        rate = 1;
        submit(hpn, 0, 0, 63, 0, 0, 0, ok);
        wait_idle();
        if (size_code == 3) begin
          submit(hpn, 1, 0, 63, 0, 4, 0, ok);
          wait_idle();
        end
        rate = 0;
        $display("streaming, %0d B slots: read %0d lines in %0d cycles", model_slot_bytes(size_code
                 ), r_lines, r_last - r_first + 1);
        if (size_code == 3)
          $display(
              "streaming, 64 B slots: wrote %0d beats in %0d cycles", w_beats, w_last - w_first + 1
          );
        return;
      end
    end
  endtask

  // Slot writes of one request behind a stalled write address channel. The two issue buffers
  // take a burst each and the gather buffer collects the rest of the request, so 16 lines of
  // 16 B slots, four beats from a beat boundary, must leave in at most three bursts.
  // Tenant 0's field updates are refused for a long time while its writes need them (zero
  // lines and exception claims). Writes of the other tenants must still finish in time.

  task automatic blocked_update_test();
    automatic bit ok;
    automatic int sent[4] = '{0, 0, 0, 0};
    automatic int done_before[4];
    automatic longint start;
    // The refusal feeds the unit's ready directly, so it changes only at a falling edge
    @(negedge clk);
    block_upd_tenant = 0;
    blocked_upd_cycles = 0;
    for (int t = 0; t < 4; t++) begin
      done_before[t] = done_by_tenant[t];
      max_latency[t] = 0;
    end
    for (int n = 0; n < 2 * NUM_PAGES / 4 && sent[0] < 10; n++) begin
      automatic int hpn = 4 * (n % (NUM_PAGES / 4));
      automatic int first = (n < NUM_PAGES / 4) ? 0 : 32;
      if (entries[hpn].ptype != PAGE_HOT) continue;
      submit(hpn, 1, first, first + 15, 0, (sent[0] % 2 == 0) ? 3 : 5, 0, ok);
      if (ok) sent[0]++;
    end
    repeat (200) @(posedge clk);

    // One write at a time per tenant, so each one's time is its own
    for (int round = 0; round < 8; round++) begin
      for (int t = 1; t < 4; t++) begin
        automatic int hpn = t + 4 * (round % (NUM_PAGES / 4));
        automatic int first = (round * 7) % 60;
        submit(hpn, 1, first, first + 3, 0, 6, 0, ok);
        if (ok) sent[t]++;
      end
      start = cycle;
      while (cycle - start < 1000 &&
             (done_by_tenant[1] - done_before[1] < sent[1] ||
              done_by_tenant[2] - done_before[2] < sent[2] ||
              done_by_tenant[3] - done_before[3] < sent[3]))
        @(posedge clk);
    end
    $display("blocked updates: tenant 0 refused for %0d cycles, %0d of %0d of its writes done",
             blocked_upd_cycles, done_by_tenant[0] - done_before[0], sent[0]);
    $display("blocked updates: tenants 1 to 3 finished %0d, %0d, %0d of %0d, %0d, %0d writes, worst %0d, %0d, %0d cycles",
             done_by_tenant[1] - done_before[1], done_by_tenant[2] - done_before[2],
             done_by_tenant[3] - done_before[3], sent[1], sent[2], sent[3], max_latency[1],
             max_latency[2], max_latency[3]);
    if (sent[0] == 0 || blocked_upd_cycles == 0)
      fail("blocked updates: tenant 0 sent no update, so the case proves nothing");
    if (done_by_tenant[0] - done_before[0] >= sent[0])
      fail("blocked updates: tenant 0 finished while its updates were refused");
    for (int t = 1; t < 4; t++) begin
      if (done_by_tenant[t] - done_before[t] < sent[t] || max_latency[t] > 200)
        fail($sformatf("blocked updates: tenant %0d writes stalled behind tenant 0's updates", t));
    end
    @(negedge clk);
    block_upd_tenant = -1;
    wait_idle();
  endtask

  task automatic gather_test();
    bit ok;
    automatic int hpn = 0;
    automatic int first = 16;
    int bursts_before;
    wait_idle();

    // A page of REP8 lines lays out in 16 B slots with no exception
    for (int i = 0; i < 64; i++) page_lines[hpn][i] = gen_line(1);
    build_page(hpn, 0);
    if (entries[hpn].layout.hot.slot_size != SLOT_16 || entries[hpn].layout.hot.exc_count != 0) begin
      fail("gather: page of REP8 lines not laid out in 16 B slots");
      return;
    end

    bursts_before = wr_bursts;
    wr_hold = 1;
    submit(hpn, 1, first, first + 15, 0, 6, 0, ok);
    if (!ok) fail("gather: write not submitted");
    repeat (500) @(posedge clk);
    wr_hold = 0;
    wait_idle();
    $display("gather: 16 lines of 16 B slots on page %0d left in %0d bursts", hpn,
             wr_bursts - bursts_before);
    if (wr_bursts - bursts_before > 3)
      fail($sformatf("gather: 16 lines in 4 beats took %0d bursts, want at most 3",
                     wr_bursts - bursts_before));
  endtask

  // Slot writes offered to the write burst entries, seen at that module's ports: the cycle of
  // the latest one, and how many landed in the beat offered in the cycle before
  longint last_offer_cycle = 0;
  int     same_beat_runs = 0;
  bit     offer_before = 0;
  longint offer_addr_before = 0;

  always @(posedge clk) begin
    automatic bit offer = rst_n && u_dut.u_commit.u_burst.i_offer;
    automatic longint addr = longint'(u_dut.u_commit.u_burst.i_offer_addr);
    if (offer) begin
      if (offer_before && !u_dut.u_commit.u_burst.o_open && addr == offer_addr_before)
        same_beat_runs++;
      last_offer_cycle = cycle;
    end
    offer_before      = offer;
    offer_addr_before = addr;
  end

  // Writes of one to eight lines of tenant 0 to a page of 16 B slots, so up to four lines share
  // a beat and go in on consecutive cycles. The last line of a request closes its burst at
  // once, the path is granted in its first valid cycle and every W beat is taken, so the beat
  // is read from the store as early as the unit allows (six cycles from the last offer to the
  // W beat). Each W beat must hold exactly the encoded lines under their strobes.
  localparam int EARLIEST_W_GAP = 6;

  task automatic same_beat_test();
    automatic int hpn = 0;
    automatic int firsts[6] = '{0, 4, 9, 12, 20, 33};
    automatic int lasts[6] = '{3, 5, 11, 19, 23, 33};
    automatic int saved_ready = ready_pct;
    automatic int runs_before = same_beat_runs;
    automatic longint min_gap = 1 << 30;
    automatic entry_t e = entries[hpn];
    automatic longint chunk = longint'(e.layout.hot.chunk_ptr);
    bit ok;
    wait_idle();
    if (e.ptype != PAGE_HOT || e.layout.hot.slot_size != SLOT_16 || e.layout.hot.exc_count != 0)
    begin
      fail("same beat: page 0 is not laid out in 16 B slots without exceptions");
      return;
    end
    ready_pct = 100;
    wdata_pct = 100;
    wr_ready_early = page_tenant(hpn);
    foreach (firsts[r]) begin
      automatic int first = firsts[r];
      automatic int last = lasts[r];
      automatic int beats = (last / 4) - (first / 4) + 1;
      w_log.delete();
      w_log_on = 1;
      submit(hpn, 1, first, last, 0, 6, 0, ok);
      if (!ok) fail($sformatf("same beat: write of lines %0d to %0d not submitted", first, last));
      wait_idle();
      w_log_on = 0;
      if (w_log.size() != beats) begin
        fail($sformatf("same beat: lines %0d to %0d sent %0d W beats, want %0d", first, last,
                       w_log.size(), beats));
        continue;
      end
      foreach (w_log[k]) begin
        automatic logic [63:0] want_strb = '0;
        automatic logic [511:0] want_data = '0;
        for (int i = first; i <= last; i++) begin
          automatic enc_result_t m = encode(page_lines[hpn][i]);
          if (chunk + i / 4 != w_log[k].beat || m.zero) continue;
          for (int b = 0; b < 16; b++) begin
            want_strb[16*(i%4)+b] = 1'b1;
            want_data[8*(16*(i%4)+b)+:8] = m.image[b];
          end
        end
        if (w_log[k].strb != want_strb)
          fail($sformatf("same beat: lines %0d to %0d, beat %0d strobe %h want %h", first, last,
                         k, w_log[k].strb, want_strb));
        for (int b = 0; b < 64; b++)
        if (want_strb[b] && w_log[k].data[8*b+:8] !== want_data[8*b+:8])
          fail($sformatf("same beat: lines %0d to %0d, beat %0d byte %0d is %h want %h", first,
                         last, k, b, w_log[k].data[8*b+:8], want_data[8*b+:8]));
      end
      if (w_log[$].at - last_offer_cycle < min_gap) min_gap = w_log[$].at - last_offer_cycle;
    end
    ready_pct = saved_ready;
    wdata_pct = -1;
    wr_ready_early = -1;
    $display("same beat: %0d lines offered into the beat of the cycle before, last offer to its W beat in %0d cycles at the least",
             same_beat_runs - runs_before, min_gap);
    if (same_beat_runs - runs_before < 6)
      fail("same beat: fewer than six lines went into the beat offered in the cycle before");
    if (min_gap != EARLIEST_W_GAP)
      fail($sformatf("same beat: last offer to W beat took %0d cycles at the least, want %0d",
                     min_gap, EARLIEST_W_GAP));
  endtask

  // All four tenants write 16 full lines to 64 B slot pages at once, twice, behind a port
  // that takes an address in about one cycle of eight and write data in every cycle. The
  // commit stage takes the tenants' lines in turn, and every 16-line write must still leave
  // as four bursts of four beats.
  task automatic gather_tenants_test();
    automatic int saved_ready = ready_pct;
    automatic int sent[4] = '{0, 0, 0, 0};
    automatic int bursts_before[4];
    automatic int short_before[4];
    wait_idle();
    for (int t = 0; t < 4; t++) begin
      bursts_before[t] = wr_bursts_tenant[t];
      short_before[t]  = wr_short_tenant[t];
    end
    ready_pct = 12;
    wdata_pct = 100;
    for (int round = 0; round < 2; round++) begin
      for (int t = 0; t < 4; t++) begin
        automatic int hpn = t + 4 * (round + 1);
        automatic bit ok = 0;
        automatic int tries = 0;
        if (entries[hpn].layout.hot.slot_size != SLOT_64) begin
          fail($sformatf("gather tenants: page %0d not laid out in 64 B slots", hpn));
          continue;
        end
        while (!ok && tries < 100) begin
          submit(hpn, 1, 16 * round, 16 * round + 15, 0, 6, 0, ok);
          if (!ok) @(posedge clk);
          tries++;
        end
        if (ok) sent[t]++;
      end
    end
    wait_idle();
    ready_pct = saved_ready;
    wdata_pct = -1;
    $display("gather tenants: bursts per tenant %0d/%0d/%0d/%0d for %0d/%0d/%0d/%0d writes of 16 lines, %0d/%0d/%0d/%0d under four beats",
             wr_bursts_tenant[0] - bursts_before[0], wr_bursts_tenant[1] - bursts_before[1],
             wr_bursts_tenant[2] - bursts_before[2], wr_bursts_tenant[3] - bursts_before[3],
             sent[0], sent[1], sent[2], sent[3], wr_short_tenant[0] - short_before[0],
             wr_short_tenant[1] - short_before[1], wr_short_tenant[2] - short_before[2],
             wr_short_tenant[3] - short_before[3]);
    for (int t = 0; t < 4; t++) begin
      if (sent[t] != 2) fail($sformatf("gather tenants: tenant %0d sent %0d writes", t, sent[t]));
      check_case("gather_tenants", wr_bursts_tenant[t] - bursts_before[t] == 4 * sent[t],
                 $sformatf("gather tenants: tenant %0d wrote %0d lines in %0d bursts, want %0d",
                           t, 16 * sent[t], wr_bursts_tenant[t] - bursts_before[t], 4 * sent[t]));
    end
  endtask

  // Idle read latency, split at the unit's ports
  bit measure = 0;
  longint t_req, t_ar, t_r, t_rbuf, t_done;

  always @(posedge clk) begin
    if (measure) begin
      if (req_valid && req_ready) t_req = cycle;
      if (mem_rd_valid != '0 && t_ar < t_req) t_ar = cycle;
      if (mem_rdata_valid && t_r < t_req) t_r = cycle;
      if (rbuf_wr_valid && t_rbuf < t_req) t_rbuf = cycle;
      if (done_valid && t_done < t_req) t_done = cycle;
    end
  end

  function automatic void check_counters(input string when);
    for (int t = 0; t < 4; t++) begin
      if (hot_lines_seen[t] != hot_lines_want[t] || zero_lines_seen[t] != zero_lines_want[t] ||
          err_memory_seen[t] != err_memory_want[t])
        fail($sformatf(
             "%s: tenant %0d counters: hot %0d/%0d zero %0d/%0d err %0d/%0d",
             when,
             t,
             hot_lines_seen[t],
             hot_lines_want[t],
             zero_lines_seen[t],
             zero_lines_want[t],
             err_memory_seen[t],
             err_memory_want[t]
             ));
    end
  endfunction

  // Reset in the middle of traffic. The models drop what was in flight and the pages are
  // laid out again from the reference contents, as software would after a reset.
  task automatic reset_under_traffic(input int delay);
    wait_idle();
    check_counters("before reset");
    fork
      traffic(400, 50, 3);
    join_none
    repeat (delay) @(posedge clk);
    reset_unit();
  endtask

  // Reset at the next falling edge, whatever is in flight
  task automatic reset_unit();
    bit ok;
    @(negedge clk);
    reset_epoch++;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    if (req_ready || mem_rd_valid != '0 || mem_wr_valid != '0 || upd_valid || wbuf_rd_valid ||
        done_valid)
      fail("port active during reset");
    req_valid = 1'b0;
    block_upd_tenant = -1;
    block_upd_mask = '0;
    rd_jobs.delete();
    wr_jobs.delete();
    b_jobs.delete();
    upd_jobs.delete();
    wbuf_jobs.delete();
    pend.delete();
    for (int hpn = 0; hpn <= NUM_PAGES; hpn++) begin
      busy_rd[hpn] = '0;
      for (int i = 0; i < 64; i++) readers[hpn][i] = 0;
      busy_wr[hpn] = '0;
      frozen[hpn] = 1'b0;
      future_valid[hpn] = '0;
    end
    for (int t = 0; t < 4; t++) begin
      buf_busy[t][0] = '0;
      buf_busy[t][1] = '0;
      hot_lines_seen[t] = 0;
      hot_lines_want[t] = 0;
      zero_lines_seen[t] = 0;
      zero_lines_want[t] = 0;
      err_memory_seen[t] = 0;
      err_memory_want[t] = 0;
    end
    for (int hpn = 0; hpn < NUM_PAGES; hpn++) build_page(hpn, hpn % 2);
    repeat (2) @(posedge clk);
    // A request waits at the port as reset ends, so it is taken in the first cycle after
    fork
      submit(3, 0, 0, 63, 0, 0, 0, ok);
    join_none
    @(posedge clk);
    #1;
    rst_n = 1'b1;
    #1;
    if (!(req_valid && req_ready)) fail("request not taken in the first cycle after reset");
    wait_idle();
    resets_done++;
  endtask

  // ------------------------------------------------------------------------------------------
  // Per-tenant paths. Requests of the tests below come from several threads, which take turns
  // at the request port.
  semaphore port_lock = new(1);
  bit       stream_on[4] = '{0, 0, 0, 0};
  int       stream_lines = 16;
  int       stream_write_pct = 0;
  int       stream_write_lines = 4;
  int       stream_depth = 4;

  // Tests listed in the known-issues list report their failures without failing the run
  bit       known_issue[string];

  function automatic void load_known_issues();
    automatic int fd = $fopen("dv/tests/known_issues.txt", "r");
    string line;
    if (fd == 0) begin
      fail("known issues list dv/tests/known_issues.txt not found");
      return;
    end
    while ($fgets(line, fd) != 0) begin
      string name;
      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(line, "%s", name) == 1) known_issue[name] = 1;
    end
    $fclose(fd);
  endfunction

  function automatic void check_case(input string test, input bit ok, input string what);
    if (ok) return;
    if (known_issue.exists(test)) $display("tb_hot known issue %s: %s", test, what);
    else fail(what);
  endfunction

  function automatic int open_requests(input int tenant);
    automatic int n = 0;
    foreach (pend[tag]) if (pend[tag].tenant == tenant) n++;
    return n;
  endfunction

  task automatic submit_locked(input int hpn, input bit write, input int first, input int last,
                               input int mask_mode, output bit ok, input int patience = 0,
                               input int data_profile = 6, input bit zero_head = 0);
    port_lock.get(1);
    submit_patience = patience;
    submit(hpn, write, first, last, mask_mode, data_profile, 0, ok, zero_head);
    submit_patience = 0;
    port_lock.put(1);
  endtask

  // Pages of raw lines lay out in 64 B slots, so a 16-line read is one 16-beat burst
  function automatic void raw_pages();
    for (int hpn = 0; hpn < NUM_PAGES; hpn++) begin
      for (int i = 0; i < 64; i++) page_lines[hpn][i] = gen_line(6);
      build_page(hpn, 0);
    end
  endfunction

  // Keeps one tenant's reads (and writes, if asked) going until its flag drops. A request the
  // unit refuses is withdrawn at once and offered again a few cycles later, so the other
  // tenants' requests get the port, as imc_xlat offers another tenant's answer.
  task automatic stream(input int tenant);
    while (stream_on[tenant]) begin
      automatic bit ok;
      automatic int hpn = tenant + 4 * $urandom_range(0, NUM_PAGES / 4 - 1);
      automatic bit write = ($urandom_range(0, 99) < stream_write_pct);
      automatic int len = write ? stream_write_lines : stream_lines;
      automatic int first = $urandom_range(0, 64 - len);
      while (stream_on[tenant] && open_requests(tenant) >= stream_depth) @(posedge clk);
      if (!stream_on[tenant]) break;
      submit_locked(hpn, write, first, first + len - 1, 0, ok, 1);
      if (!ok) repeat (4) @(posedge clk);
    end
  endtask

  // Latest completion time of each tenant's requests started after a given cycle
  function automatic int worst_open(input int tenant);
    automatic int worst = 0;
    foreach (pend[tag])
    if (pend[tag].tenant == tenant && int'(cycle - pend[tag].start) > worst)
      worst = int'(cycle - pend[tag].start);
    return worst;
  endfunction

  // Streams of tenants first to last
  task automatic start_streams(input int first, input int last = 3);
    for (int t = first; t <= last; t++) begin
      automatic int tt = t;
      stream_on[tt] = 1;
      fork
        stream(tt);
      join_none
    end
  endtask

  function automatic void stream_defaults();
    stream_lines = 16;
    stream_write_lines = 4;
    stream_write_pct = 0;
    stream_depth = 4;
    wdata_pct = -1;
  endfunction

  function automatic void stop_streams();
    for (int t = 0; t < 4; t++) stream_on[t] = 0;
  endfunction

  // Tenants 1 to 3 stream for a number of cycles, keeping the worst open wait of each, then
  // stop and drain
  task automatic watch_streams(input int cycles, ref int worst[4]);
    repeat (cycles) begin
      @(posedge clk);
      for (int t = 1; t < 4; t++) if (worst_open(t) > worst[t]) worst[t] = worst_open(t);
    end
    stop_streams();
    repeat (400) @(posedge clk);
  endtask

  // Tenant 0's read and write paths are refused for 2,000 cycles while it has reads and writes
  // waiting. Tenants 1 to 3 keep two 16-line reads or 4-line writes each in flight, and each
  // must finish within 200 cycles: the R data of all six requests (96 beats at the model's
  // 85 % data rate, 113 cycles), 40 cycles of DRAM latency and about 30 cycles of grants and
  // pipelines come to 183. None of tenant 0's may finish.
  task automatic hol_test();
    automatic int done_before[4];
    automatic int worst[4] = '{0, 0, 0, 0};
    automatic bit ok;
    wait_idle();
    for (int t = 0; t < 4; t++) begin
      done_before[t] = done_by_tenant[t];
      max_latency[t] = 0;
    end
    rd_refuse[0] = 1;
    wr_refuse[0] = 1;
    submit_locked(0, 0, 0, 15, 0, ok);
    submit_locked(4, 0, 16, 31, 0, ok);
    submit_locked(8, 1, 0, 3, 0, ok);
    submit_locked(12, 1, 8, 11, 0, ok);
    submit_locked(16, 1, 20, 23, 0, ok);
    stream_write_pct = 50;
    stream_depth = 2;
    start_streams(1);
    watch_streams(2000, worst);
    for (int t = 1; t < 4; t++) if (max_latency[t] > worst[t]) worst[t] = max_latency[t];
    $display("hol: tenant 0 refused, %0d of its requests done; tenants 1 to 3 finished %0d, %0d, %0d, worst %0d, %0d, %0d cycles",
             done_by_tenant[0] - done_before[0], done_by_tenant[1] - done_before[1],
             done_by_tenant[2] - done_before[2], done_by_tenant[3] - done_before[3], worst[1],
             worst[2], worst[3]);
    if (done_by_tenant[0] != done_before[0]) fail("hol: tenant 0 finished while refused");
    for (int t = 1; t < 4; t++) begin
      if (done_by_tenant[t] - done_before[t] < 10)
        fail($sformatf("hol: tenant %0d finished too few requests", t));
      if (worst[t] > 200) fail($sformatf("hol: tenant %0d waited %0d cycles", t, worst[t]));
    end
    stream_write_pct = 0;
    stream_depth = 4;
    rd_refuse = '0;
    wr_refuse = '0;
    wait_idle();
  endtask

  // Tenant 0 holds beat buffer room with 16-beat reads refused at its path. Tenants 1 to 3
  // must still issue, and each of their 16-line reads finishes within the bound of hol_test,
  // with two reads of each tenant in flight.
  task automatic reserve_test();
    automatic int done_before[4];
    automatic int worst[4] = '{0, 0, 0, 0};
    automatic bit ok;
    wait_idle();
    for (int t = 0; t < 4; t++) done_before[t] = done_by_tenant[t];
    rd_refuse[0] = 1;
    for (int k = 0; k < 4; k++) submit_locked(4 * k, 0, 16 * k, 16 * k + 15, 0, ok);
    repeat (100) @(posedge clk);
    stream_depth = 2;
    start_streams(1);
    watch_streams(1500, worst);
    stream_depth = 4;
    $display("reserve: tenant 0 refused with %0d beats in use; tenants 1 to 3 finished %0d, %0d, %0d, worst %0d, %0d, %0d cycles",
             u_dut.u_rd_sched.beats_used_r[0], done_by_tenant[1] - done_before[1],
             done_by_tenant[2] - done_before[2], done_by_tenant[3] - done_before[3], worst[1],
             worst[2], worst[3]);
    for (int t = 1; t < 4; t++) begin
      if (done_by_tenant[t] - done_before[t] < 10)
        fail($sformatf("reserve: tenant %0d finished too few reads", t));
      check_case("reserve", worst[t] <= 200,
                 $sformatf("reserve: tenant %0d waited %0d cycles", t, worst[t]));
    end
    rd_refuse = '0;
    wait_idle();
  endtask

  // Tenant 0's partial-strobe write needs old lines, and its read path is granted only once
  // in 300 cycles. A full-line write of tenant 1 behind it in the write sequencer must still
  // finish within 300 cycles.
  task automatic step_aside_test();
    automatic int done_before[4];
    automatic longint start;
    automatic bit ok;
    wait_idle();
    for (int t = 0; t < 4; t++) done_before[t] = done_by_tenant[t];
    fork
      begin
        for (int n = 0; n < 20; n++) begin
          rd_refuse[0] = 1;
          repeat (299) @(posedge clk);
          rd_refuse[0] = 0;
          @(posedge clk);
        end
        rd_refuse[0] = 1;
      end
    join_none
    submit_locked(0, 1, 0, 15, 2, ok);
    repeat (20) @(posedge clk);
    start = cycle;
    submit_locked(1, 1, 16, 31, 0, ok);
    while (done_by_tenant[1] == done_before[1] && cycle - start < 3000) @(posedge clk);
    $display("step aside: tenant 1's full-line write done after %0d cycles, tenant 0's %0s",
             cycle - start, done_by_tenant[0] == done_before[0] ? "still waiting" : "done");
    if (cycle - start > 300)
      fail($sformatf("step aside: tenant 1's write took %0d cycles", cycle - start));
    disable fork;
    rd_refuse[0] = 0;
    wait_idle();
  endtask

  // Tenants 1 to 3 keep the decoder busy with a steady stream of beats while tenant 0 reads
  // one zero line. The read must finish within 16 cycles of waiting plus the pipeline.
  task automatic zero_starve_test();
    automatic int hpn0 = 0;
    automatic longint start;
    automatic int done_before;
    automatic bit ok;
    wait_idle();
    page_lines[hpn0][9] = '0;
    build_page(hpn0, 0);
    if (!entries[hpn0].zero_map[9]) fail("zero starve: line 9 is not a zero line");
    start_streams(1);
    repeat (300) @(posedge clk);
    done_before = done_by_tenant[0];
    start = cycle;
    submit_locked(hpn0, 0, 9, 9, 0, ok);
    while (done_by_tenant[0] == done_before && cycle - start < 3000) @(posedge clk);
    $display("zero starve: zero line read done after %0d cycles", cycle - start);
    if (cycle - start > 60)
      fail($sformatf("zero starve: zero line read took %0d cycles", cycle - start));
    stop_streams();
    wait_idle();
  endtask

  // The port grants the valid paths of each channel in the ratio 1:2:3:4, a read address in
  // rd_pct % of cycles and a write address in wr_pct %, with 24 to 40 cycles of latency. Every
  // tenant keeps depth requests of the given length open, write_pct % of them full-line
  // writes. Every path must stay valid back to back, so each tenant's share of the beats of
  // both channels follows the weights within two points.
  task automatic weights_test(input string name, input int lines, input int write_pct,
                              input int rd_pct, input int wr_pct, input int depth);
    automatic longint beats[4];
    automatic longint total = 0;
    wait_idle();
    for (int t = 0; t < 4; t++) begin
      rd_grant_beats[t]  = 0;
      wr_grant_beats[t]  = 0;
      rd_valid_cycles[t] = 0;
      wr_valid_cycles[t] = 0;
      rd_credit[t]       = 0;
      wr_credit[t]       = 0;
    end
    share_cycles = 0;
    ar_pct = rd_pct;
    aw_pct = wr_pct;
    wdata_pct = 100;
    mem_lat_min = 24;
    mem_lat_max = 40;
    weighted = 1;
    stream_lines = lines;
    stream_write_lines = lines;
    stream_write_pct = write_pct;
    stream_depth = depth;
    start_streams(0);
    repeat (4000) @(posedge clk);
    share_count = 1;
    repeat (26000) @(posedge clk);
    share_count = 0;
    stop_streams();
    for (int t = 0; t < 4; t++) begin
      beats[t] = rd_grant_beats[t] + wr_grant_beats[t];
      total += beats[t];
    end
    if (total == 0) total = 1;
    $display("%s: beats %0d/%0d/%0d/%0d (%0.1f/%0.1f/%0.1f/%0.1f %%), valid read %0.1f/%0.1f/%0.1f/%0.1f %%, write %0.1f/%0.1f/%0.1f/%0.1f %% of %0d cycles",
             name, beats[0], beats[1], beats[2], beats[3], 100.0 * beats[0] / total,
             100.0 * beats[1] / total, 100.0 * beats[2] / total, 100.0 * beats[3] / total,
             100.0 * rd_valid_cycles[0] / share_cycles, 100.0 * rd_valid_cycles[1] / share_cycles,
             100.0 * rd_valid_cycles[2] / share_cycles, 100.0 * rd_valid_cycles[3] / share_cycles,
             100.0 * wr_valid_cycles[0] / share_cycles, 100.0 * wr_valid_cycles[1] / share_cycles,
             100.0 * wr_valid_cycles[2] / share_cycles, 100.0 * wr_valid_cycles[3] / share_cycles,
             share_cycles);
    if (write_pct != 0)
      $display("%s: read beats %0d/%0d/%0d/%0d, write beats %0d/%0d/%0d/%0d", name,
               rd_grant_beats[0], rd_grant_beats[1], rd_grant_beats[2], rd_grant_beats[3],
               wr_grant_beats[0], wr_grant_beats[1], wr_grant_beats[2], wr_grant_beats[3]);
    for (int t = 0; t < 4; t++) begin
      automatic real share = 100.0 * beats[t] / total;
      check_case(name, share >= 10.0 * (t + 1) - 2.0 && share <= 10.0 * (t + 1) + 2.0,
                 $sformatf("%s: tenant %0d got %0.1f %% of the beats, want %0d +/- 2", name, t,
                           share, 10 * (t + 1)));
    end
    weighted = 0;
    ar_pct = -1;
    aw_pct = -1;
    stream_defaults();
    wait_idle();
    mem_lat_min = 4;
    mem_lat_max = 40;
  endtask

  // Request slots. Each tenant has four of its own, and takes one of the 48 shared only while
  // none of its requests waits for the address generator or the write sequencer.
  // First tenant 0's read path is refused, so its first two one-line reads wait in the read
  // path's request stage, the third in the address generator and the fourth in the table. Its
  // fifth read must be refused while a read of tenant 1 is taken.
  // Then tenant 0 reads alone with 300 cycles of memory latency, so every read it has is in
  // flight. It must get 52 slots, its own four and the 48 shared, and a read of tenant 1 must
  // still be taken.
  task automatic slots_test();
    automatic int taken;
    wait_idle();
    rd_refuse[0] = 1;
    offer_reads(0, 24, taken);
    $display("slots: tenant 0 with its read path refused got %0d slots", taken);
    check_case("slots", taken == 4,
               $sformatf("slots: tenant 0 got %0d slots with its reads waiting, want 4", taken));
    offer_reads(1, 1, taken);
    if (taken != 1) fail("slots: a read of tenant 1 was refused while tenant 0 held its slots");
    rd_refuse[0] = 0;
    wait_idle();

    mem_lat_min = 300;
    mem_lat_max = 300;
    offer_reads(0, 60, taken);
    $display("slots: tenant 0 with its reads in flight got %0d slots", taken);
    check_case("slots", taken == 52,
               $sformatf("slots: tenant 0 got %0d slots with its reads in flight, want 52", taken));
    offer_reads(1, 1, taken);
    if (taken != 1) fail("slots: a read of tenant 1 was refused while tenant 0 held 52 slots");
    wait_idle();
    mem_lat_min = 4;
    mem_lat_max = 40;
  endtask

  // Offers one-line reads of a tenant, each for 20 cycles, until one is refused or count are
  // taken
  task automatic offer_reads(input int tenant, input int count, output int taken);
    taken = 0;
    for (int k = 0; k < count; k++) begin
      automatic bit ok;
      submit_locked(tenant + 4 * (k % 6), 0, 40 + k / 6, 40 + k / 6, 0, ok, 20);
      if (!ok) break;
      taken++;
    end
  endtask

  // Tenant 1 streams 16-line full-line writes, four at a time, first alone and then beside up
  // to eight 8-line writes of each stuck tenant (tenant 0, or the tenants of the mask) that
  // cannot finish. In the backlog case their write paths are refused. In the held cases their
  // writes are mostly zero lines and each begins with a line that needs a zero-bit update, and
  // every update of theirs is refused, as imc_xlat does while the miss registers are busy, so
  // each stuck tenant is held and gives back the lines behind its commit head. Every other path
  // and buffer is ready in every cycle. Tenant 1 must keep 90 % of its lone W beat rate (the margin covers the random
  // B delays). Each write of tenant 1 must finish
  // within 160 cycles. The sequencer moves the 64 lines of the four writes at five lines per
  // seven cycles at least (five commit credits against the seven-cycle round trip from the pick
  // to the commit), 90 cycles. The last line then takes about 25 cycles from its issue to its
  // AW, 6 to its last W beat, up to 30 to its B and 2 to the completion, 153 in all. Once the
  // stuck tenants are let go, all their writes must finish, and the completion checks read
  // every line they wrote back through the page model.
  task automatic backlog_test(input string name, input bit held, input bit [3:0] stuck = 4'b0001);
    automatic int holds_before[4] = hold_starts;
    automatic int lone_beats;
    automatic int lone_worst;
    automatic int beats;
    automatic int worst;
    automatic int waiting[4] = '{0, 0, 0, 0};
    automatic bit ok;
    wait_idle();
    ready_pct = 100;
    wdata_pct = 100;
    stream_write_pct = 100;
    stream_write_lines = 16;
    stream_depth = 4;
    stream_window(1, lone_beats, lone_worst);

    @(negedge clk);
    if (held) block_upd_mask = stuck;
    else wr_refuse = stuck;
    for (int t = 0; t < 4; t++) begin
      if (!stuck[t]) continue;
      for (int k = 0; k < 8; k++) begin
        submit_locked(t + 4 * (k % 6), 1, 8 * (k / 6), 8 * (k / 6) + 7, 0, ok, 20, held ? 3 : 6,
                      held);
        if (!ok) break;
        waiting[t]++;
      end
    end
    repeat (200) @(posedge clk);
    stream_window(1, beats, worst);
    $display("%s: tenant 1 alone %0d W beats in 3,000 cycles, worst %0d cycles; beside %0d/%0d/%0d stuck writes of tenants 0/2/3 %0d beats, worst %0d cycles",
             name, lone_beats, lone_worst, waiting[0], waiting[2], waiting[3], beats, worst);
    for (int t = 0; t < 4; t++) begin
      if (!stuck[t]) continue;
      if (waiting[t] < 4) fail($sformatf("%s: tenant %0d got only %0d writes in", name, t,
                                         waiting[t]));
      if (open_requests(t) != waiting[t])
        fail($sformatf("%s: a write of tenant %0d finished", name, t));
      if (held && hold_starts[t] == holds_before[t])
        fail($sformatf("%s: tenant %0d was never held, so the case proves nothing", name, t));
    end
    check_case(name, beats * 10 >= lone_beats * 9,
               $sformatf("%s: tenant 1 moved %0d W beats beside the stuck writes, %0d alone",
                         name, beats, lone_beats));
    check_case(name, worst <= 160 && lone_worst <= 160,
               $sformatf("%s: a write of tenant 1 took %0d cycles (%0d alone)", name, worst,
                         lone_worst));
    @(negedge clk);
    wr_refuse = '0;
    block_upd_mask = '0;
    stream_defaults();
    ready_pct = 70;
    wait_idle();
  endtask

  // Held tenants
  // A tenant whose commit head has waited UPD_HOLD_WAIT cycles for its field update is held and
  // gives back every line behind its head, which it issues again once the head has gone. The
  // cases below hold tenant 0 by refusing its field updates, then let it go and check every line
  // it wrote through the page model. The hold starts about UPD_HOLD_WAIT cycles after tenant 0's
  // first refused update.
  localparam int UPD_HOLD_WAIT = 8;

  // Events inside the unit, only to check that each case reaches the situation it is written
  // for: holds started, old-line answers thrown away, heads applied while their tenant still
  // gives lines back, and requests that step aside for a hold with no other request waiting
  int hold_starts[4] = '{0, 0, 0, 0};
  int old_discards[4] = '{0, 0, 0, 0};
  int applied_in_give_back = 0;
  int aside_alone = 0;
  int parked_held = 0;

  function automatic bit giving_back(input int tenant);
    return u_dut.held[tenant] && (u_dut.u_commit.rest_valid[tenant] || u_dut.lines_out[tenant]);
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      automatic int lane = int'(u_dut.u_commit.lane_r);
      for (int t = 0; t < 4; t++) if (u_dut.u_commit.u_upd.hold_set[t]) hold_starts[t]++;
      if (u_dut.u_wr_seq.i_old_valid && !u_dut.u_wr_seq.old_keep)
        old_discards[u_dut.u_wr_seq.i_old_tenant]++;
      if (u_dut.u_commit.pop && !u_dut.u_commit.drop && giving_back(lane)) applied_in_give_back++;
      if (u_dut.u_commit.o_overflow_valid && u_dut.held[lane]) parked_held++;
      if (u_dut.u_wr_seq.u_issue.held_wait && !u_dut.u_wr_seq.u_issue.waiting) aside_alone++;
    end
  end

  // Starts refusing tenant 0's updates, and waits for the first refused one. Returns the cycle
  // at which the hold is due, or -1 if no update came.
  task automatic hold_tenant0(input string name, output longint hold_at);
    automatic longint start = cycle;
    hold_at = -1;
    while (first_refused[0] < 0 && cycle - start < 1000) @(posedge clk);
    if (first_refused[0] < 0) begin
      fail($sformatf("%s: tenant 0 sent no field update, so the case proves nothing", name));
      return;
    end
    hold_at = first_refused[0] + UPD_HOLD_WAIT + 1;
  endtask

  // Lets tenant 0's updates through and waits for its open requests. Gives the cycles from the
  // release to the last completion, or -1 if they did not finish in 3,000 cycles.
  task automatic release_tenant0(output int took);
    automatic longint start;
    @(negedge clk);
    block_upd_mask = '0;
    start = cycle;
    while (open_requests(0) != 0 && cycle - start < 3000) @(posedge clk);
    took = (open_requests(0) == 0) ? int'(cycle - start) : -1;
  endtask

  function automatic int reads_in_flight(input int tenant);
    automatic int n = 0;
    foreach (rd_jobs[k]) if (rd_jobs[k].tenant == tenant) n++;
    return n;
  endfunction

  // Tenant 0 writes a first line that flips between zero and nonzero, then 15 lines with random
  // byte strobes to a page of raw lines, so its head waits for a refused zero-bit update while
  // the lines behind it ask for their old lines. Reads take 150 cycles, so those reads are
  // still in flight when the hold starts, and their answers must be thrown away. The write must
  // finish within 300 cycles of the release. A line that asks for its old line takes at most 56 cycles (buffer read 3,
  // old-line request and grant 6, latency 40, decode and merge 7). After the hold the tenant
  // has its own pool entry only, until its first line is applied, and then five, so its 15
  // lines take one round alone and three rounds of five, 224 cycles. The last line then needs
  // about 25 cycles to its AW, 6 to its W beat, up to 30 to its B and 2 to the completion.
  task automatic held_partial_test();
    automatic longint hold_at;
    automatic int in_flight = 0;
    automatic int discards = old_discards[0];
    automatic int took;
    automatic bit ok;
    wait_idle();
    ready_pct = 100;
    wdata_pct = 100;
    mem_lat_min = 150;
    mem_lat_max = 150;
    first_refused[0] = -1;
    @(negedge clk);
    block_upd_mask = 4'b0001;
    submit_locked(0, 1, 8, 23, 2, ok, 0, 6, 1);
    if (!ok) fail("held_partial: write not submitted");
    hold_tenant0("held_partial", hold_at);
    while (hold_at >= 0 && cycle < hold_at) @(posedge clk);
    in_flight = reads_in_flight(0);
    mem_lat_min = 4;
    mem_lat_max = 40;
    repeat (400) @(posedge clk);
    if (open_requests(0) != 1) fail("held_partial: tenant 0's write finished while held");
    release_tenant0(took);
    discards = old_discards[0] - discards;
    $display("held_partial: %0d old-line reads of tenant 0 in flight as the hold started, %0d answers thrown away, write done %0d cycles after the release",
             in_flight, discards, took);
    check_case("held_partial", in_flight != 0 && discards != 0,
               "held_partial: no old-line answer was thrown away, so the case proves nothing");
    check_case("held_partial", took >= 0 && took <= 300,
               $sformatf("held_partial: tenant 0's write took %0d cycles after the release", took));
    ready_pct = 70;
    wdata_pct = -1;
    wait_idle();
  endtask

  // Tenant 0 writes a flipping first line and 15 raw lines, all full, so the lines behind its
  // waiting head fill its commit credits and pool entries. Its update is let through a few cycles after the
  // hold is due, one cycle later in each round, so the head is applied while those lines are
  // still being given back. Each write must finish within 160 cycles of the release, the bound
  // of backlog for a tenant with five credits.
  task automatic held_apply_test();
    automatic int worst = 0;
    automatic int applied_before = applied_in_give_back;
    wait_idle();
    ready_pct = 100;
    wdata_pct = 100;
    for (int round = 0; round < 10; round++) begin
      automatic longint hold_at;
      automatic int took;
      automatic bit ok;
      first_refused[0] = -1;
      @(negedge clk);
      block_upd_mask = 4'b0001;
      submit_locked(4 * (round % 6), 1, 16 + 2 * round, 31 + 2 * round, 0, ok, 0, 6, 1);
      if (!ok) fail($sformatf("held_apply: write of round %0d not submitted", round));
      hold_tenant0("held_apply", hold_at);
      while (hold_at >= 0 && cycle < hold_at + round - 2) @(posedge clk);
      release_tenant0(took);
      if (took < 0 || took > worst) worst = (took < 0) ? 1 << 30 : took;
    end
    $display("held_apply: ten writes let go around their holds, %0d heads applied while lines were given back, the slowest done %0d cycles after its release",
             applied_in_give_back - applied_before, worst);
    check_case("held_apply", applied_in_give_back != applied_before,
               "held_apply: no head was applied while its tenant gave lines back");
    check_case("held_apply", worst <= 160,
               $sformatf("held_apply: a write took %0d cycles after its release", worst));
    ready_pct = 70;
    wdata_pct = -1;
    wait_idle();
  endtask

  // Tenant 0's page holds REP8 lines in 16 B slots with no room for an exception, and it writes
  // 16 raw lines there. Its head waits for a refused exception claim, and the tenant is held.
  // Once let go, the claim overflows, and the write must park at its first line within 120
  // cycles of the release. The claim's answer takes up to 12 cycles. The tenant then has its own
  // credit only, and the lines it gave back (nine at most) go through the commit stage again one
  // per seven-cycle round trip, 63 cycles, to be dropped there as parked lines. The first needs
  // about 4 cycles to its pick and the request's reload, stop and completion about 5, 84 in all.
  // The completion checks then treat the parked lines.
  task automatic held_overflow_test();
    automatic longint hold_at;
    automatic int took;
    automatic int parks = park_count[PARK_OVERFLOW];
    automatic int parked_before = parked_held;
    automatic bit ok;
    wait_idle();
    for (int i = 0; i < 64; i++) page_lines[0][i] = gen_line(1);
    build_page(0, 0);
    if (entries[0].layout.hot.slot_size != SLOT_16 || entries[0].layout.hot.exc_cap != 0) begin
      fail("held_overflow: page 0 is not in 16 B slots without exception room");
      return;
    end
    ready_pct = 100;
    wdata_pct = 100;
    first_refused[0] = -1;
    @(negedge clk);
    block_upd_mask = 4'b0001;
    submit_locked(0, 1, 8, 23, 0, ok, 0, 7);
    if (!ok) fail("held_overflow: write not submitted");
    hold_tenant0("held_overflow", hold_at);
    while (hold_at >= 0 && cycle < hold_at + 100) @(posedge clk);
    if (open_requests(0) != 1) fail("held_overflow: tenant 0's write finished while held");
    release_tenant0(took);
    $display("held_overflow: write parked %0d cycles after the release", took);
    if (park_count[PARK_OVERFLOW] != parks + 1) fail("held_overflow: the write did not park");
    check_case("held_overflow", parked_held != parked_before,
               "held_overflow: the write did not overflow while its tenant was held");
    check_case("held_overflow", took >= 0 && took <= 120,
               $sformatf("held_overflow: tenant 0's write took %0d cycles after the release", took));
    ready_pct = 70;
    wdata_pct = -1;
    wait_idle();
  endtask

  // Tenant 0's one write of a flipping line and 31 full lines stalls under sequencing behind its
  // waiting head, with no other request waiting. Once held, the request must step aside and give
  // its lines back, so a 16-line write of tenant 1 started then has five commit credits. It must
  // finish within 120 cycles: its 16 lines at five per seven cycles take 23, and the last one
  // about 63 from its issue to the completion (as in backlog). On its own credit it would need
  // 112 cycles for the lines alone. After the release tenant 0's write must finish within 160
  // cycles, because it resumes with five credits and 31 lines at most.
  task automatic held_only_test();
    automatic longint hold_at;
    automatic longint start;
    automatic int took;
    automatic int other;
    automatic int done_before = done_by_tenant[1];
    automatic int alone_before = aside_alone;
    automatic bit ok;
    wait_idle();
    ready_pct = 100;
    wdata_pct = 100;
    first_refused[0] = -1;
    @(negedge clk);
    block_upd_mask = 4'b0001;
    submit_locked(0, 1, 16, 47, 0, ok, 0, 6, 1);
    if (!ok) fail("held_only: write not submitted");
    hold_tenant0("held_only", hold_at);
    while (hold_at >= 0 && cycle < hold_at + 20) @(posedge clk);
    start = cycle;
    submit_locked(1, 1, 0, 15, 0, ok, 0, 6);
    if (!ok) fail("held_only: tenant 1's write not submitted");
    while (done_by_tenant[1] == done_before && cycle - start < 3000) @(posedge clk);
    other = int'(cycle - start);
    if (open_requests(0) != 1) fail("held_only: tenant 0's write finished while held");
    release_tenant0(took);
    $display("held_only: tenant 1's write done in %0d cycles beside the held write, which was done %0d cycles after its release",
             other, took);
    check_case("held_only", aside_alone != alone_before,
               "held_only: the held request did not step aside while it was alone");
    check_case("held_only", other <= 120,
               $sformatf("held_only: tenant 1's write took %0d cycles", other));
    check_case("held_only", took >= 0 && took <= 160,
               $sformatf("held_only: tenant 0's write took %0d cycles after the release", took));
    ready_pct = 70;
    wdata_pct = -1;
    wait_idle();
  endtask

  // The unit is reset in the cycle after tenant 0's hold starts, while it gives back the lines
  // behind its head and tenant 1 streams full-line writes. After the reset, a write of each
  // tenant must finish within 160 cycles and read back through the page model.
  task automatic held_reset_test();
    automatic longint hold_at;
    automatic longint start;
    automatic int resets_before = resets_done;
    automatic int took[2] = '{0, 0};
    automatic bit in_give_back;
    automatic bit ok;
    wait_idle();
    ready_pct = 100;
    wdata_pct = 100;
    stream_write_pct = 100;
    stream_write_lines = 16;
    first_refused[0] = -1;
    @(negedge clk);
    block_upd_mask = 4'b0001;
    for (int k = 0; k < 4; k++) submit_locked(4 * k, 1, 0, 15, 0, ok, 20, 6, 1);
    start_streams(1, 1);
    hold_tenant0("held_reset", hold_at);
    start = cycle;
    while (!u_dut.held[0] && cycle - start < 1000) @(posedge clk);
    @(posedge clk);
    in_give_back = giving_back(0);
    stop_streams();
    reset_unit();
    check_case("held_reset", in_give_back,
               "held_reset: tenant 0 was not giving lines back when the reset came");
    if (resets_done != resets_before + 1) fail("held_reset: the reset did not finish");
    stream_defaults();
    for (int t = 0; t < 2; t++) begin
      automatic int done_before = done_by_tenant[t];
      submit_locked(t, 1, 32, 47, 0, ok, 0, 6, t == 0);
      if (!ok) fail($sformatf("held_reset: write of tenant %0d not submitted", t));
      start = cycle;
      while (done_by_tenant[t] == done_before && cycle - start < 3000) @(posedge clk);
      took[t] = int'(cycle - start);
      check_case("held_reset", took[t] <= 160,
                 $sformatf("held_reset: tenant %0d's write took %0d cycles after the reset", t,
                           took[t]));
    end
    $display("held_reset: reset while tenant 0 gave lines back, then writes of tenants 0 and 1 done in %0d and %0d cycles",
             took[0], took[1]);
    ready_pct = 70;
    wdata_pct = -1;
    wait_idle();
  endtask

  // One tenant streams for 3,000 cycles after 300 to warm up, then stops and drains. Gives its
  // W beats in the window and the longest time any of its requests took.
  task automatic stream_window(input int tenant, output int beats, output int worst);
    automatic int start_beats;
    worst = 0;
    max_latency[tenant] = 0;
    start_streams(tenant, tenant);
    repeat (300) @(posedge clk);
    start_beats = wr_beats_tenant[tenant];
    repeat (3000) begin
      @(posedge clk);
      if (worst_open(tenant) > worst) worst = worst_open(tenant);
    end
    beats = wr_beats_tenant[tenant] - start_beats;
    stop_streams();
    while (open_requests(tenant) != 0) @(posedge clk);
    if (max_latency[tenant] > worst) worst = max_latency[tenant];
  endtask

  // ------------------------------------------------------------------------------------------
  initial begin
    int seed_unused;
    bit ok;
    req = '0;
    load_known_issues();
    repeat (5) @(posedge clk);
    rst_n = 1'b1;

    codec_test(3000);
    decoder_header_test();

    // Pages of every slot size, some with spare exception room, one ZERO and one COLD
    for (int hpn = 0; hpn < NUM_PAGES; hpn++) fill_page(hpn, hpn % 6, hpn % 3 == 0);
    entries[NUM_PAGES] = '0;
    entries[NUM_PAGES].ptype = PAGE_COLD;
    for (int i = 0; i < 64; i++) page_lines[NUM_PAGES][i] = '0;
    begin
      automatic int sizes[4] = '{0, 0, 0, 0};
      for (int hpn = 0; hpn < NUM_PAGES; hpn++)
      if (entries[hpn].ptype == PAGE_HOT) sizes[int'(entries[hpn].layout.hot.slot_size)]++;
      $display("pages: slot sizes 0/16/32/64 B = %0d/%0d/%0d/%0d", sizes[0], sizes[1], sizes[2],
               sizes[3]);
      for (int k = 0; k < 4; k++) if (sizes[k] == 0) fail($sformatf("no page of slot code %0d", k));
    end

    // Idle single-line read latency
    ready_pct = 100;
    mem_lat_min = 10;
    mem_lat_max = 10;
    measure = 1;
    for (int hpn = 0; hpn < NUM_PAGES; hpn++) begin
      if (entries[hpn].ptype == PAGE_HOT && entries[hpn].layout.hot.slot_size == SLOT_16 &&
          !entries[hpn].zero_map[5]) begin
        repeat (5) @(posedge clk);
        submit(hpn, 0, 5, 5, 0, 0, 0, ok);
        wait_idle();
        break;
      end
    end
    measure = 0;
    $display(
        "idle hot read (16 B slot): request to read request %0d, R beat to read buffer %0d, read buffer to done %0d cycles",
        t_ar - t_req, t_rbuf - t_r, t_done - t_rbuf);
    if (t_rbuf - t_r > 3) fail("R beat to read buffer over three cycles");

    // Streaming rates with no backpressure
    rdata_pct = 100;
    measure_rate(1);
    measure_rate(2);
    measure_rate(3);
    rdata_pct   = 85;

    // Whole-page reads of every page, then random reads
    ready_pct   = 70;
    mem_lat_min = 4;
    mem_lat_max = 40;
    for (int hpn = 0; hpn < NUM_PAGES; hpn++) begin
      submit(hpn, 0, 0, 63, 0, 0, 0, ok);
    end
    wait_idle();
    traffic(150, 0, 0);
    wait_idle();
    $display("reads done: %0d requests", completed);

    // Lookup errors and a COLD page
    submit(1, 0, 0, 3, 0, 0, 1, ok);
    submit(2, 1, 0, 3, 0, 0, 1, ok);
    submit(NUM_PAGES, 0, 4, 9, 0, 0, 0, ok);
    wait_idle();
    submit(NUM_PAGES, 1, 4, 9, 0, 0, 0, ok);
    wait_idle();
    check_counters("lookup errors");

    // Writes: full lines, then partial strobes, then a mix with reads
    traffic(120, 100, 0);
    wait_idle();
    $display("full-line writes done: %0d requests", completed);
    traffic(120, 100, 3);
    wait_idle();
    $display("partial writes done: %0d requests", completed);
    traffic(300, 50, 3);
    wait_idle();

    // Zero page: zero write, then nonzero write
    for (int hpn = 0; hpn < NUM_PAGES; hpn++) begin
      if (entries[hpn].ptype == PAGE_ZERO) begin
        wbuf_data[page_tenant(hpn)][0] = '0;
        submit(hpn, 1, 10, 10, 0, 5, 0, ok);
        wait_idle();
        submit(hpn, 0, 0, 63, 0, 0, 0, ok);
        wait_idle();
        submit(hpn, 1, 10, 12, 1, 4, 0, ok);
        wait_idle();
        break;
      end
    end

    // Overflow: fill a page with lines that fit no slot
    for (int round = 0; round < 6; round++) begin
      automatic int hpn = $urandom_range(0, NUM_PAGES - 1);
      automatic entry_t e = entries[hpn];
      if (e.ptype != PAGE_HOT || e.layout.hot.slot_size == SLOT_64) continue;
      submit(hpn, 1, 0, 63, round % 2 == 0 ? 0 : 3, 4, 0, ok);
      wait_idle();
    end

    // Read error on the data of one page, then decode faults
    for (int hpn = 0; hpn < NUM_PAGES; hpn++) begin
      automatic entry_t e = entries[hpn];
      if (e.ptype == PAGE_HOT && e.zero_map != '1) begin
        for (int b = 0; b < 80; b++) poison_rd[longint'(e.layout.hot.chunk_ptr)+b] = 1;
        submit(hpn, 0, 0, 63, 0, 0, 0, ok);
        wait_idle();
        poison_rd.delete();
        break;
      end
    end
    for (int hpn = 0; hpn < NUM_PAGES; hpn++) begin
      automatic entry_t e = entries[hpn];
      if (e.ptype == PAGE_HOT && e.layout.hot.slot_size inside {SLOT_16, SLOT_32}) begin
        automatic int line = -1;
        for (int i = 0; i < 64; i++) begin
          automatic bit is_exc = 0;
          for (int k = 0; k < int'(e.layout.hot.exc_count); k++)
          if (e.layout.hot.exc_line[k] == LINE_W'(i)) is_exc = 1;
          if (!e.zero_map[i] && !is_exc && line < 0) line = i;
        end
        if (line >= 0) begin
          automatic
          longint
          beat = longint'(e.layout.hot.chunk_ptr) + (line * model_slot_bytes(
              int'(e.layout.hot.slot_size)
          )) / 64;
          automatic int off = (line * model_slot_bytes(int'(e.layout.hot.slot_size))) % 64;
          automatic logic [511:0] saved = dram[beat];
          dram[beat][8*off+:8] = 8'h07;
          submit(hpn, 0, line, line, 0, 0, 0, ok);
          wait_idle();
          dram[beat] = saved;
          break;
        end
      end
    end

    // Write error responses
    fail_b_tenant = 1;
    for (int n = 0; n < 4; n++) begin
      submit(1 + 4 * n, 1, 8 * n, 8 * n + 7, 0, 1, 0, ok);
      wait_idle();
    end
    fail_b_tenant   = -1;

    // Entry update errors on tenant 2
    fail_upd_tenant = 2;
    for (int n = 0; n < 6; n++) begin
      submit(2 + 4 * (n % 5), 1, 8 * n, 8 * n + 9, n % 4, n % 5, 0, ok);
      wait_idle();
    end
    fail_upd_tenant = -1;

    // Old-line reads of partial writes that return errors
    for (int hpn = 0; hpn < NUM_PAGES; hpn++) begin
      automatic entry_t e = entries[hpn];
      if (e.ptype == PAGE_HOT && e.zero_map[15:0] != '1) begin
        for (int b = 0; b < 80; b++) poison_rd[longint'(e.layout.hot.chunk_ptr)+b] = 1;
        submit(hpn, 1, 0, 15, 2, 2, 0, ok);
        wait_idle();
        poison_rd.delete();
        break;
      end
    end

    // Slow memory with heavy backpressure
    ready_pct   = 25;
    mem_lat_min = 50;
    mem_lat_max = 300;
    traffic(150, 50, 3);
    wait_idle();
    ready_pct   = 70;
    mem_lat_min = 4;
    mem_lat_max = 40;

    // Reset in mid-traffic, twice at different points
    reset_under_traffic(150);
    reset_under_traffic(611);
    if (resets_done != 2) fail("reset phase did not finish");

    gather_test();
    same_beat_test();
    blocked_update_test();

    // Per-tenant paths
    step_aside_test();
    raw_pages();
    gather_tenants_test();
    hol_test();
    reserve_test();
    zero_starve_test();
    weights_test("weights_hot", 16, 0, 3, 3, 4);
    weights_test("weights_lines", 1, 0, 20, 20, 8);
    weights_test("weights_mixed", 16, 50, 3, 12, 8);
    slots_test();
    backlog_test("backlog", 0);
    backlog_test("held_updates", 1);
    backlog_test("held_two", 1, 4'b0101);
    backlog_test("held_three", 1, 4'b1101);
    held_partial_test();
    held_apply_test();
    held_overflow_test();
    held_only_test();
    held_reset_test();

    // Final sweep: every page read back
    for (int hpn = 0; hpn < NUM_PAGES; hpn++) submit(hpn, 0, 0, 63, 0, 0, 0, ok);
    wait_idle();

    check_counters("end");
    $display("requests %0d (SLVERR %0d), parks none/overflow/zero/cold = %0d/%0d/%0d/%0d",
             completed, resp_err_count, park_count[0], park_count[1], park_count[2], park_count[3]);
    $display("updates set/clr/claim = %0d/%0d/%0d, write bursts %0d beats %0d, read beats %0d",
             upd_count[0], upd_count[1], upd_count[2], wr_bursts, wr_beats, rd_beats_total);
    $display("rewrites %0d, requests started beside another on the same page %0d", rewrites,
             shared_page_starts);
    if (park_count[1] == 0) fail("no overflow park seen");
    if (shared_page_starts == 0) fail("no two requests ran on one page");
    if (upd_count[2] == 0) fail("no exception claim seen");
    $display("room flags checked after %0d offers, %0d of them refused", room_checks,
             room_refusals);
    if (room_refusals == 0) fail("no offer was refused, so the room flags were never clear");
    if (errors == 0) $display("tb_hot PASSED");
    else $error("tb_hot FAILED with %0d errors", errors);
    $finish;
  end

endmodule
