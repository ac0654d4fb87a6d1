// Slot classes and limiter constants of the memory port
package imc_memport_pkg;
  import imc_pkg::*;

  localparam int RD_SLOT_W = $clog2(NUM_RD_SLOTS);
  localparam int WR_SLOT_W = $clog2(NUM_WR_SLOTS);
  localparam int BEATS_W = MEM_LEN_W + 1;

  // Slot groups, in slot index order
  localparam int NUM_GROUPS = NUM_TENANTS + 3;
  localparam int GROUP_JOB_META = NUM_TENANTS;
  localparam int GROUP_MIGR = NUM_TENANTS + 1;
  localparam int GROUP_SHARED = NUM_TENANTS + 2;

  // Read slots: 2 metadata per tenant, 4 job metadata, 8 migration, 44 shared
  localparam int RD_META_PER_TENANT = 2;
  localparam int RD_JOB_META = 4;
  localparam int RD_MIGR = 8;

  // Write slots: 1 metadata per tenant, 2 job metadata, 4 migration, 22 shared
  localparam int WR_META_PER_TENANT = 1;
  localparam int WR_JOB_META = 2;
  localparam int WR_MIGR = 4;

  // Background limiter
  localparam int BG_SUBWINDOWS = BG_WINDOW / BG_SUBWINDOW;
  localparam int BG_SUB_CYCLE_W = $clog2(BG_SUBWINDOW);
  localparam int BG_SUB_INDEX_W = $clog2(BG_SUBWINDOWS);
  localparam int BG_COUNT_W = $clog2(2 * BG_SUBWINDOW + 1);
  localparam int BG_USED_W = BG_SHARE_W + 1;

  // Deficit round robin
  localparam int QUANTUM_SHIFT = 6;
  localparam int QUANTUM_W = WEIGHT_W + QUANTUM_SHIFT;
  localparam int DEFICIT_W = 13;
  localparam int DEBT_MAX = 512;
  localparam int FLIGHT_W = $clog2(NUM_RD_SLOTS + NUM_WR_SLOTS + 1);

  // Background turn, one grant cycle in BG_EVERY of a tenant's while it has background waiting
  localparam int BG_EVERY = 4;
  localparam int STREAK_W = $clog2(BG_EVERY);

  // Claim paths: the read requesters, then the write requesters
  localparam int NUM_PATHS = NUM_MEM_RD_SRC + NUM_MEM_WR_SRC;
  localparam int PATH_W = $clog2(NUM_PATHS);

  // Paths of the units other than the hot unit, which any tenant may use. The paths after
  // them belong to one tenant each, path NUM_SHARED_PATHS + j * NUM_TENANTS + t to tenant t.
  localparam int NUM_SHARED_PATHS = 3;

  function automatic logic [MEM_SRC_W-1:0] wr_stream(input logic [MEM_WR_SRC_W-1:0] path);
    return (path < MEM_WR_SRC_W'(SRC_HOT_WR)) ? MEM_SRC_W'(path) : SRC_HOT;
  endfunction

  function automatic int group_first(input bit write, input int group);
    int per_tenant;
    int job_meta;
    int migr;
    per_tenant = write ? WR_META_PER_TENANT : RD_META_PER_TENANT;
    job_meta = write ? WR_JOB_META : RD_JOB_META;
    migr = write ? WR_MIGR : RD_MIGR;
    if (group < NUM_TENANTS) return group * per_tenant;
    if (group == GROUP_JOB_META) return NUM_TENANTS * per_tenant;
    if (group == GROUP_MIGR) return NUM_TENANTS * per_tenant + job_meta;
    return NUM_TENANTS * per_tenant + job_meta + migr;
  endfunction

  function automatic int group_last(input bit write, input int group);
    int num_slots;
    num_slots = write ? NUM_WR_SLOTS : NUM_RD_SLOTS;
    if (group == GROUP_SHARED) return num_slots - 1;
    return group_first(write, group + 1) - 1;
  endfunction

  // Reserved group of a request, or the shared group when it has none
  typedef logic [$clog2(NUM_GROUPS)-1:0] group_t;

  function automatic group_t reserved_group(mem_class_e mclass, logic bg,
                                            logic [TENANT_W-1:0] tenant);
    if (mclass == CLASS_META) begin
      return bg ? group_t'(GROUP_JOB_META) : group_t'(tenant);
    end
    if (mclass == CLASS_MIGR) return group_t'(GROUP_MIGR);
    return group_t'(GROUP_SHARED);
  endfunction

  function automatic logic [QUANTUM_W-1:0] quantum(input logic [WEIGHT_W-1:0] weight);
    logic [WEIGHT_W-1:0] effective;
    effective = (weight == '0) ? WEIGHT_W'(1) : weight;
    return {effective, QUANTUM_SHIFT'(0)};
  endfunction

endpackage
