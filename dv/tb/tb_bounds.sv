// Service bounds of the interface specification (Tenant isolation), in cycles
package tb_bounds_pkg;
  localparam int TENANTS = 4;

  typedef int weights_t[TENANTS];

  // Terms
  localparam longint QUANTUM_BEATS = 64;
  localparam longint BURST_BEATS_MAX = 16;
  localparam longint DEBT_LIMIT = 512;
  localparam longint BG_TURN = 4;
  localparam longint BG_DRAIN = 17 * 256;
  localparam longint BG_PATHS = 5;

  // Write of up to 16 full lines to a HOT page with no exception claim. The constant is 1,075
  // lines through the write sequencer at 37 cycles each plus 1,840 cycles of pipelines, and each
  // field update adds a hold that gives back 9 lines and ends 30 cycles after its head.
  localparam longint WRITE_STAGES = 41_615;
  localparam longint HOLD_CYCLES = 363;
  localparam longint WRITE_BURSTS = 4;
  localparam longint WRITES_AHEAD = 31;

  // Jobs, as accesses of P each
  localparam longint JOB_ONCHIP = 2048;
  localparam longint ZERO_WRITE_ACCESSES = 101;
  localparam longint RELAYOUT_ACCESSES = 197;
  localparam longint PROMOTION_ACCESSES = 461;
  localparam longint DEMOTION_ACCESSES = 461;
  localparam longint RELEASE_ACCESSES = 445;
  localparam longint PARKED_JOBS = 19;

  // Q_t and k_t
  function automatic longint quantum(int weight);
    return QUANTUM_BEATS * longint'(weight == 0 ? 1 : weight);
  endfunction

  function automatic longint debt_slack();
    return DEBT_LIMIT - 1 + 4 * BURST_BEATS_MAX;
  endfunction

  function automatic longint climb_turns(int weight);
    return debt_slack() / quantum(weight) + 1;
  endfunction

  // N_t
  function automatic longint grant_bound(weights_t weights, int t);
    longint turns = climb_turns(weights[t]);
    longint bound = 1 + 2 * (4 * turns + 1);
    for (int v = 0; v < TENANTS; v++)
      if (v != t) bound += (turns + 1) * quantum(weights[v]) + debt_slack();
    return bound;
  endfunction

  // F_t, from the miss to the AR of its fill
  function automatic longint fill_bound(weights_t weights, int t);
    return 4 * (grant_bound(weights, t) + 1) + 3;
  endfunction

  // B_t, with U field updates
  function automatic longint write_bound(weights_t weights, int t, int updates,
                                         longint read_latency, longint write_latency);
    longint holds = HOLD_CYCLES * longint'(updates);
    longint fills = (1 + longint'(updates)) * (fill_bound(weights, t) + read_latency);
    longint bursts = WRITE_BURSTS *
        (2 * grant_bound(weights, t) + 1 + WRITES_AHEAD * BURST_BEATS_MAX);
    return WRITE_STAGES + holds + fills + bursts + write_latency;
  endfunction

  function automatic string write_bound_terms(weights_t weights, int t, int updates,
                                              longint read_latency, longint write_latency);
    return $sformatf(
        "B %0d = %0d + 363 U + (1 + U)(F %0d + R %0d) + 4(2 N %0d + 1 + 31 L %0d) + W %0d, U = %0d",
        write_bound(weights, t, updates, read_latency, write_latency), WRITE_STAGES,
        fill_bound(weights, t), read_latency, grant_bound(weights, t), BURST_BEATS_MAX,
        write_latency, updates);
  endfunction

  // C_v, G_t and P_t
  function automatic longint claim_bound(weights_t weights, int v, longint read_latency,
                                         longint write_latency);
    longint latency = read_latency > write_latency ? read_latency : write_latency;
    return latency + BG_DRAIN + (BG_TURN + 1) * grant_bound(weights, v) + 2;
  endfunction

  function automatic longint background_bound(weights_t weights, int t, longint read_latency,
                                              longint write_latency);
    longint claim = 0;
    for (int v = 0; v < TENANTS; v++) begin
      longint value = claim_bound(weights, v, read_latency, write_latency);
      if (value > claim) claim = value;
    end
    return (BG_TURN + 1) * grant_bound(weights, t) + 1 + BG_PATHS * claim;
  endfunction

  function automatic longint access_bound(weights_t weights, int t, longint read_latency,
                                          longint write_latency);
    longint latency = read_latency > write_latency ? read_latency : write_latency;
    return BG_PATHS * background_bound(weights, t, read_latency, write_latency) + latency;
  endfunction

  // Job duration and parked requests
  function automatic longint job_bound(longint accesses, longint access);
    return accesses * access + JOB_ONCHIP;
  endfunction

  function automatic longint parked_bound(longint longest_job);
    return PARKED_JOBS * longest_job;
  endfunction

  // The specification's own figures at equal weights, with R = W = 64 where they need them.
  // Returns the number of figures that differ, each one printed.
  function automatic int check_examples();
    weights_t equal = '{default: 1};
    longint access = access_bound(equal, 0, 64, 64);
    longint figures[string];
    longint expected[string];
    int wrong = 0;

    figures["k at weight 1"] = climb_turns(1);
    figures["k at weight 9"] = climb_turns(9);
    figures["N"] = grant_bound(equal, 0);
    figures["F"] = fill_bound(equal, 0);
    figures["B - R - W at U = 0"] = write_bound(equal, 0, 0, 0, 0);
    figures["G"] = background_bound(equal, 0, 64, 64);
    figures["P"] = access;
    figures["first write to a ZERO page"] = job_bound(ZERO_WRITE_ACCESSES, access);
    figures["overflow relayout"] = job_bound(RELAYOUT_ACCESSES, access);
    figures["promotion"] = job_bound(PROMOTION_ACCESSES, access);
    figures["demotion"] = job_bound(DEMOTION_ACCESSES, access);
    figures["page release"] = RELEASE_ACCESSES * access;
    figures["19 T"] = parked_bound(job_bound(PROMOTION_ACCESSES, access));

    expected["k at weight 1"] = 9;
    expected["k at weight 9"] = 1;
    expected["N"] = 3_720;
    expected["F"] = 14_887;
    expected["B - R - W at U = 0"] = 88_250;
    expected["G"] = 133_691;
    expected["P"] = 668_519;
    expected["first write to a ZERO page"] = 67_522_467;
    expected["overflow relayout"] = 131_700_291;
    expected["promotion"] = 308_189_307;
    expected["demotion"] = 308_189_307;
    expected["page release"] = 297_490_955;
    expected["19 T"] = 64'd5_855_596_833;

    foreach (expected[name]) begin
      if (figures[name] != expected[name]) begin
        $display("bounds: %s is %0d, the specification gives %0d", name, figures[name],
                 expected[name]);
        wrong++;
      end
    end
    return wrong;
  endfunction
endpackage
