// AXI4 master for one tenant port, with its own response checks
package tb_axi_master_pkg;
  import imc_pkg::*;
  import tb_pkg::*;

  class tb_axi_master;
    int port;
    virtual tb_host_if vif;
    tb_rng rng;
    tb_model model;

    // Knobs
    int rready_percent = 100;
    int bready_percent = 100;
    int addr_gap_max = 0;
    int w_gap_percent = 0;
    bit w_stop;
    bit w_ahead;

    // Issue queues and requests in flight
    axi_txn aw_queue[$];
    axi_txn ar_queue[$];
    axi_txn w_queue[$];
    axi_txn reads[$];
    axi_txn writes[$];
    axi_txn r_current;
    axi_txn deferred_write[$];
    string deferred_text[$];

    // Handshakes of this cycle, taken by the environment in port order
    axi_txn aw_accepted[$];
    axi_txn ar_accepted[$];

    int outstanding;
    int unsigned completed;
    int unsigned slverr_seen;
    int unsigned allowed_errors;
    longint last_progress;
    int unsigned epoch;

    function new(int port_index, virtual tb_host_if host_vif, tb_model ref_model,
                 longint unsigned seed);
      port  = port_index;
      vif   = host_vif;
      model = ref_model;
      rng   = new(seed * 8 + port_index);
    endfunction

    function void push(axi_txn t);
      t.port = port;
      t.t_issue = tb_cycle;
      if (outstanding == 0) last_progress = tb_cycle;
      outstanding++;
      if (t.write) aw_queue.push_back(t);
      else ar_queue.push_back(t);
      if (t.write && w_ahead) w_queue.push_back(t);
    endfunction

    // Reset drops everything in flight on both ends
    function void abort();
      aw_queue.delete();
      ar_queue.delete();
      w_queue.delete();
      reads.delete();
      writes.delete();
      aw_accepted.delete();
      ar_accepted.delete();
      r_current   = null;
      outstanding = 0;
      deferred_write.delete();
      deferred_text.delete();
      epoch++;
    endfunction

    function void idle_outputs();
      vif.awvalid = 1'b0;
      vif.wvalid = 1'b0;
      vif.arvalid = 1'b0;
      vif.rready = 1'b0;
      vif.bready = 1'b0;
      vif.awid = '0;
      vif.awaddr = '0;
      vif.awlen = '0;
      vif.awsize = '0;
      vif.awburst = '0;
      vif.awlock = '0;
      vif.wdata = '0;
      vif.wstrb = '0;
      vif.wlast = '0;
      vif.arid = '0;
      vif.araddr = '0;
      vif.arlen = '0;
      vif.arsize = '0;
      vif.arburst = '0;
      vif.arlock = '0;
    endfunction

    task automatic run();
      idle_outputs();
      fork
        drive_aw();
        drive_w();
        drive_ar();
        take_r();
        take_b();
      join_none
    endtask

    // Address channels
    task automatic drive_aw();
      axi_txn t;
      int gap;
      forever begin
        @(negedge vif.clk);
        if (!vif.rst_n) begin
          t = null;
          vif.awvalid = 1'b0;
          continue;
        end
        if (t == null && aw_queue.size() > 0) begin
          if (gap > 0) gap--;
          else begin
            t   = aw_queue.pop_front();
            gap = rng.range(0, addr_gap_max);
            if (!w_ahead) w_queue.push_back(t);
          end
        end
        vif.awvalid = t != null;
        if (t != null) begin
          vif.awid = t.id;
          vif.awaddr = t.addr;
          vif.awlen = t.len;
          vif.awsize = t.size;
          vif.awburst = t.burst;
          vif.awlock = t.lock;
        end
        @(posedge vif.clk);
        if (t != null && vif.rst_n && vif.awready) begin
          t.accepted = 1'b1;
          t.t_accept = tb_cycle;
          aw_accepted.push_back(t);
          writes.push_back(t);
          last_progress = tb_cycle;
          t = null;
        end
      end
    endtask

    task automatic drive_ar();
      axi_txn t;
      int gap;
      forever begin
        @(negedge vif.clk);
        if (!vif.rst_n) begin
          t = null;
          vif.arvalid = 1'b0;
          continue;
        end
        if (t == null && ar_queue.size() > 0) begin
          if (gap > 0) gap--;
          else begin
            t   = ar_queue.pop_front();
            gap = rng.range(0, addr_gap_max);
          end
        end
        vif.arvalid = t != null;
        if (t != null) begin
          vif.arid = t.id;
          vif.araddr = t.addr;
          vif.arlen = t.len;
          vif.arsize = t.size;
          vif.arburst = t.burst;
          vif.arlock = t.lock;
        end
        @(posedge vif.clk);
        if (t != null && vif.rst_n && vif.arready) begin
          t.accepted = 1'b1;
          t.t_accept = tb_cycle;
          ar_accepted.push_back(t);
          reads.push_back(t);
          last_progress = tb_cycle;
          t = null;
        end
      end
    endtask

    // Write data follows the AW order and may lag it or be withheld
    task automatic drive_w();
      axi_txn t;
      int beat;
      int delay;
      bit presenting;
      int unsigned my_epoch;
      forever begin
        @(negedge vif.clk);
        if (!vif.rst_n || my_epoch != epoch) begin
          t = null;
          presenting = 1'b0;
          my_epoch = epoch;
          vif.wvalid = 1'b0;
          continue;
        end
        if (t == null && w_queue.size() > 0) begin
          t = w_queue[0];
          beat = 0;
          delay = t.w_delay;
        end
        if (!presenting && t != null && !w_stop && !t.w_withhold) begin
          if (delay > 0) delay--;
          else if (w_gap_percent == 0 || !rng.percent(w_gap_percent)) begin
            presenting = 1'b1;
            vif.wdata  = t.wdata[beat];
            vif.wstrb  = t.wstrb[beat];
            vif.wlast  = beat == t.beats() - 1;
          end
        end
        vif.wvalid = presenting;
        @(posedge vif.clk);
        if (presenting && vif.rst_n && vif.wready && my_epoch == epoch) begin
          presenting = 1'b0;
          last_progress = tb_cycle;
          beat++;
          if (beat == t.beats()) begin
            t.w_done   = 1'b1;
            t.t_w_done = tb_cycle;
            void'(w_queue.pop_front());
            t = null;
          end
        end
      end
    endtask

    // Responses
    task automatic take_r();
      forever begin
        @(negedge vif.clk);
        vif.rready = vif.rst_n && (rready_percent >= 100 || rng.percent(rready_percent));
        @(posedge vif.clk);
        if (vif.rst_n && vif.rvalid && vif.rready) begin
          last_progress = tb_cycle;
          check_r(vif.rid, vif.rdata, vif.rresp, vif.rlast);
        end
      end
    endtask

    task automatic take_b();
      forever begin
        @(negedge vif.clk);
        vif.bready = vif.rst_n && (bready_percent >= 100 || rng.percent(bready_percent));
        @(posedge vif.clk);
        if (vif.rst_n && vif.bvalid && vif.bready) begin
          last_progress = tb_cycle;
          check_b(vif.bid, vif.bresp);
        end
      end
    endtask

    function void check_r(bit [HOST_ID_W-1:0] id, bit [DATA_W-1:0] data, bit [1:0] resp, bit last);
      axi_txn t;
      int k;
      if (r_current != null && r_current.id != id) begin
        tb_error($sformatf(
                 "port %0d: R of id %0h interleaved into %s", port, id, r_current.describe()));
        return;
      end
      if (r_current == null) begin
        foreach (reads[i]) begin
          if (reads[i].id == id) begin
            r_current = reads[i];
            break;
          end
        end
        if (r_current == null) begin
          tb_error($sformatf("port %0d: R with id %0h and nothing outstanding on it", port, id));
          return;
        end
      end
      t = r_current;
      k = t.beats_seen;
      if (k == 0) t.t_first = tb_cycle;
      if (k == 0) t.resp_seen = resp;
      else if (resp != t.resp_seen)
        tb_error($sformatf(
                 "port %0d: %s RRESP %0d on beat %0d after %0d on beat 0",
                 port,
                 t.describe(),
                 resp,
                 k,
                 t.resp_seen
                 ));
      check_resp(t, resp, $sformatf("beat %0d", k));

      // A read with a second allowed outcome must match one of the two over the whole burst
      if (resp == RESP_OKAY && t.exp_resp == RESP_OKAY && t.alt_data.size() > 0) begin
        for (int b = 0; b < STRB_W; b++) begin
          if (t.exp_mask[k][b] && data[8*b+:8] != t.exp_data[k][8*b+:8]) t.exp_missed = 1'b1;
          if (t.exp_mask[k][b] && data[8*b+:8] != t.alt_data[k][8*b+:8]) t.alt_missed = 1'b1;
        end
        if (k == t.beats() - 1 && t.exp_missed && t.alt_missed)
          tb_error($sformatf(
                   "port %0d: %s matches neither allowed outcome", port, t.describe()));
      end else if (resp == RESP_OKAY && t.exp_resp == RESP_OKAY) begin
        bit [STRB_W-1:0] mask = t.exp_mask[k];
        for (int b = 0; b < STRB_W; b++) begin
          if (mask[b] && model.errors_expected && model.unknown_at(
                  t.port, (beat_addr(t, k) & ~64'd63) + b
              ))
            mask[b] = 1'b0;
        end
        for (int b = 0; b < STRB_W; b++) begin
          if (mask[b] && data[8*b+:8] != t.exp_data[k][8*b+:8]) begin
            longint unsigned addr = (beat_addr(t, k) & ~64'd63) + b;
            axi_txn pending = older_write(t, addr);
            string text = $sformatf(
                "port %0d: %s beat %0d byte %0d read %02h, expected %02h",
                port,
                t.describe(),
                k,
                b,
                data[8*b+:8],
                t.exp_data[k][8*b+:8]
            );
            // With errors injected, an older write of the byte may still fail; judge at its B
            if (model.errors_expected && pending != null) begin
              deferred_write.push_back(pending);
              deferred_text.push_back(text);
            end else begin
              tb_error(text);
            end
            break;
          end
        end
      end
      if (last != (k == t.beats() - 1))
        tb_error($sformatf("port %0d: %s RLAST %0d on beat %0d", port, t.describe(), last, k));
      t.beats_seen++;
      if (last || t.beats_seen >= t.beats()) begin
        t.t_done = tb_cycle;
        if (model.trace_addr != '1) model.trace(t, $sformatf("done with RRESP %0d", t.resp_seen));
        foreach (reads[i]) begin
          if (reads[i] == t) begin
            reads.delete(i);
            break;
          end
        end
        r_current = null;
        outstanding--;
        completed++;
      end
    endfunction

    // An outstanding write accepted before the read that covers the byte
    function axi_txn older_write(axi_txn read, longint unsigned addr);
      foreach (writes[i]) begin
        longint unsigned first;
        longint unsigned last;
        burst_span(writes[i], first, last);
        if (writes[i].t_accept <= read.t_accept && addr >= first && addr <= last) return writes[i];
      end
      return null;
    endfunction

    function void check_b(bit [HOST_ID_W-1:0] id, bit [1:0] resp);
      axi_txn t;
      int index = -1;
      foreach (writes[i]) begin
        if (writes[i].id == id) begin
          index = i;
          break;
        end
      end
      if (index < 0) begin
        tb_error($sformatf("port %0d: B with id %0h and nothing outstanding on it", port, id));
        return;
      end
      t = writes[index];
      if (!t.w_done) tb_error($sformatf("port %0d: B before the last W of %s", port, t.describe()));
      t.resp_seen = resp;
      if (model.trace_addr != '1) model.trace(t, $sformatf("done with BRESP %0d", resp));
      check_resp(t, resp, "B");
      if (resp != RESP_OKAY && t.exp_resp == RESP_OKAY && t.error_allowed) model.poison(t);
      for (int i = deferred_write.size() - 1; i >= 0; i--) begin
        if (deferred_write[i] == t) begin
          if (resp == RESP_OKAY)
            tb_error({deferred_text[i], ", and the older write of the byte ended OKAY"});
          deferred_write.delete(i);
          deferred_text.delete(i);
        end
      end
      t.t_done  = tb_cycle;
      t.t_first = tb_cycle;
      writes.delete(index);
      outstanding--;
      completed++;
    endfunction

    function void check_resp(axi_txn t, bit [1:0] resp, string where);
      if (resp == RESP_SLVERR) slverr_seen++;
      if (resp == t.exp_resp) return;
      if (t.exp_resp == RESP_OKAY && resp == RESP_SLVERR && t.error_allowed) begin
        allowed_errors++;
        return;
      end
      tb_error(
          $sformatf(
          "port %0d: %s %s response %0d, expected %0d", port, t.describe(), where, resp, t.exp_resp
          ));
    endfunction
  endclass

endpackage
