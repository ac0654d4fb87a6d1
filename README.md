# Sunstone-IMC

Sunstone-IMC is an inline memory compression controller for a CXL Type-3 memory expander. Four
tenants reach it through their own 512-bit AXI4 ports. Every 4 KB host page is translated
through a mapping table in DRAM, cached on chip, to a compressed layout, and the block reaches
DRAM through one 512-bit AXI4 master. Recently used pages are HOT, in a per-line base-plus-delta
layout, and pages in regions nobody touched for an epoch are demoted to COLD, four LZ4 blocks of
1 KB. It is written in SystemVerilog for one 320 MHz clock, with ASAP7 as the reference flow.

```
 tenant ports 0..3 (AXI4)
        |
 +------v------+  dispatch  +-----------+  entry   +-----------+
 | imc_ingress |----------->| imc_xlat  |--------->|  imc_hot  |
 | trackers,   |<-----------| entry     |<---------| line      |
 | page locks, |  done/park | cache,    |  field   | codec,    |
 | buffers     |            | miss regs |  updates | slots     |
 +------+------+            +-----+-----+          +-----+-----+
   park |  ^ holds, marks         | fills per tenant     |
 +------v-------------+      +----+------+               |
 | imc_migrate        |----->| imc_alloc |               |
 | 2 x 4 KB buffers,  |      | buddy     |               |
 | imc_cold (LZ4),    |      | lists,    |               |
 | scanner, release   |      | quotas    |               |
 +------+-------------+      +-----+-----+               |
        |                          |                     |
 +------v--------------------------v---------------------v-----+
 | imc_memport: slot classes, deficit round robin over tenants, |
 | background limiter, AXI4 master                              |
 +------------------------------+-------------------------------+
                                | DRAM (AXI4)
 APB <--> imc_regs: registers, commands, counters, interrupt
```

## What works

- Four AXI4 slave ports with partition checks (SLVERR on the offending port only), disabled
  tenants, FIXED and exclusive handling, INCR, WRAP and narrow bursts, and per-ID order.
- 96 trackers (16 per tenant, a programmed cap on the shared 32), the page lock table with
  line-range conflicts, holds and the acceptance bypass, requests still in a port queue counted
  as waiting, and 64-line read and write buffers per tenant.
- The translation cache: 8 ways, 1,024 entries, per-tenant way masks, pseudo-LRU, 18 miss
  registers (3 per tenant, 6 for the jobs and the epoch scanner), a fill path per tenant and one for jobs, write-back
  ordering, atomic field updates answered per tenant, flush and table initialization.
- HOT pages: the base-plus-delta line codec at one line per cycle, coalesced slot reads, masked
  slot writes, zero lines, exceptions, read-modify-write for partial strobes, and overflow
  parking, with per-tenant commit queues. A tenant whose oldest write line waits 8 cycles for
  its field update is held and gives back every later line, with its shared commit credits and
  pool entries, to be read again from the write buffer once the line is applied, so one
  tenant's held updates never slow another's writes. Each tenant has its own address generator,
  read and write path to the memory port, beat reservation and write gather, so a burst that
  waits for its tenant's turn holds up no other tenant's. The hot unit has 64 request slots,
  four of each tenant's own and 48 shared, lent to tenants whose requests are all in flight. The
  translation cache hands answers, and the ingress dispatches, only to tenants with room in the
  next unit. The write sequencer skips a tenant whose writes already wait for its turn at the
  port or whose field updates are held, so the other tenants' write paths stay filled.
- COLD pages: a read or write of a COLD page parks, and a promotion decompresses the four blocks
  in the migration engine's codec lanes, answers the parked reads from its buffer before it
  commits, merges the parked writes and lays the page out HOT. A promotion refused by the quota
  leaves the page COLD, with its reads answered and its writes SLVERR.
- Demotion: at each epoch (a programmed cycle count or CTRL.EPOCH) the scanner reads and clears
  the access bits of every 256 KB region and reads its hot bit, which the jobs set when a page
  may have become HOT. Only regions whose access bit stayed clear and whose hot bit is set are
  looked up, with four lookups in flight and without filling the cache, and demotions of HOT
  pages are queued within each tenant's token budget from a per-tenant resume point. A demotion
  compresses the page into four LZ4 blocks (no chunk for a zero block, raw above 512 B) and gives
  up if it saves no space or a request on the page is outstanding in its stop window, which
  closes at the last B of its chunk writes.
- Rewrite jobs (overflow relayout, first nonzero write to a ZERO page, promotion) and demotions on
  two 4 KB buffers under the page hold, started round robin over tenants, committed after every
  B, and aborted cleanly on any error response or a malformed block, with MIG_ERR, JOB_ERRORS and
  the interrupt.
- The page release command: software names a tenant and a range of its pages, and a job per page
  commits the ZERO entry and frees the chunks without a quota check, so a tenant at its quota can
  give storage back.
- The buddy allocator: free lists in DRAM with doubly linked headers, frame records, splitting and
  coalescing, per-tenant frames, quotas charged by whole frames with reservations, watermarks and
  the low-space interrupt, flush to the control block and RESTORE, which refuses a control block
  closed since its flush. The block is closed before the first allocation, free or INIT after a
  flush, RESTORE or reset, and before the commit of any job that frees chunks it did not
  allocate (a page release, an all-zero demotion, a promotion to ZERO). A metadata read error leaves
  every chunk on a list or with its owner, with free bytes and charges exact, and answers the
  job's allocation with an error flag. A metadata write error fences the allocator (no
  allocation or merge, STATUS.ALLOC_FENCED and its interrupt) until INIT.
- The memory port: 64 read and 32 write slots with class reservations, one path per traffic
  class and per-tenant paths for fills and tenant data, one deficit round robin over tenants for
  every class with a stated grant bound, whose weights give their shares of all beats, reads and
  writes together, while the tenants keep requests waiting at the port (a write keeps its tenant
  busy until its B),
  foreground before background within a tenant except for one grant cycle in four while the
  tenant's background waits, and the background limiter counted at R and W, with claims per
  background path, admitting a read and a write every cycle.
- APB registers (PREADY low during reset), commands (INIT, FLUSH and RESTORE, each quiescing the jobs first, RESUME,
  EPOCH, RELEASE), 22
  counters of 64 bits per tenant that count every event even when two units report one in the
  same cycle, the interrupt, and the C header `sw/include/imc_regs.h`.

Place and route runs unit by unit at the slow and fast corners (`make pnr`, doc/synthesis.rst,
Layout), the routed and synthesized netlists are proved equal to their RTL (`make equiv`), and
the synthesized whole design runs top-level tests in the simulator (`make gate-test`). Not built
yet: the layout of `imc_xlat`, `imc_hot` and `imc_migrate`, which have no size parameters, and a
routed `imc_cold`.

## Measured results

| Figure | Result | Target | Measured by |
| --- | --- | --- | --- |
| Idle hot-read hit, cycles added to the DRAM model's 64 | 15 | at most 16 | `make measure-latency` (also in `make test`) |
| Share of memory-port beats, four tenants saturating random reads, equal weights, 100,000 cycles | 25.00, 25.01, 25.01, 24.99 % of 58,999 beats | 25 % +/- 3 % each | `make measure-share` |
| Shares of memory-port beats at weights 1, 2, 3 and 4, every tenant keeping ten 16-line reads outstanding, ARREADY high in 3 % of cycles, 26,000 cycles | seed 1: 10.03, 19.98, 30.64, 39.34 %; seeds 2 to 4 give tenant 3 37.28, 39.52 and 38.62 % | 10, 20, 30, 40 % +/- 3 | `make measure-weights` (`weighted_reads`, seeds 1 to 4) |
| The same with half the requests 16-line full-strobe writes, ARREADY and AWREADY high in 12 % of cycles, 40,000 cycles | 10.19, 19.72, 30.09, 39.99 % | 10, 20, 30, 40 % +/- 3 | `make measure-weights` (`weighted_mixed`) |
| The same weights with forty one-line reads outstanding per tenant, ARREADY high in 20 % of cycles, 30,000 cycles | 9.68, 19.09, 29.18, 42.05 % | 10, 20, 30, 40 % +/- 3 | `make measure-weights` (`weighted_lines`) |
| The same one-line reads, read latency 24 to 40 cycles, ARREADY high in 55, 70 and 90 % of cycles (0.55, 0.70 and 0.90 beats per cycle, an address taken in every cycle with ARREADY high), 60,000 cycles | 9.98, 19.96, 30.26, 39.80 %; 10.70, 19.85, 29.91, 39.53 %; 10.27, 20.32, 30.84, 38.56 % | 10, 20, 30, 40 % +/- 3 | `make measure-weights` (`weighted_lines_port`, `weighted_lines_port70`, `weighted_lines_port90`) |
| The same at ARREADY 95 % (0.95 beats per cycle) | 11.41, 22.62, 33.73, 32.24 % (not met, listed) | 10, 20, 30, 40 % +/- 3 | `make measure-weights` (`weighted_lines_port95`) |
| The same with 4-line reads, ARREADY high in 10 % of cycles | 9.82, 19.53, 30.30, 40.35 % | 10, 20, 30, 40 % +/- 3 | `make measure-weights` (`weighted_short`) |
| Shares of tenants 1 to 3 while tenant 0 also reads COLD pages at its quota, so its promotions are skipped | 31.43, 31.43, 31.45 % (tenant 0 5.69 %, 653 promotions skipped); the others take what tenant 0 leaves | each within 5 % of 25 % (at least 23.75 %) | `make measure-churn-share` |
| Shares of tenants 1 to 3 while tenant 0 at its quota has its promotions succeed and its pages demoted every epoch | 25.16, 25.32, 25.13 % (tenant 0 24.38 %; 28 promotions, 30 demotions, 66 promotions skipped; 10,250 background beats), on a port carrying 0.67 beats per cycle | each within 5 % of 25 % (at least 23.75 %) | `make measure-churn-promote` |
| Epoch scan of four 16 GiB partitions (one page short in the last, from the width of PART_LIMIT) | walk with no candidate region 4,108 cycles; 8 candidate regions, entries cached, 4,539; 256 candidate regions with 256 demotions, 306,885 cached and 314,904 not cached | the specification's formula (4,768; 294,752; 299,040) | `make measure-scan` |
| Rewrite job of a 4 KB page (1 KB relaid out as raw 4 KB), default BG_SHARE, no host traffic | 404 cycles per page; its background traffic spans 552 cycles for 17 R and 65 W beats, and the 64 W beats of the new chunk take 64 cycles | none stated | `make measure-job-rate` |
| Cold compressor output on the generated pages against lz4 default block compression | 168,024 B against 163,928 B (1.025) | within 10 % | `make cold-size` |
| Cold compression, cycles per 4 KB page with pages back to back (seeds 1 to 3) | 1,024 for every page | 1,024 (4 B per cycle) | `make test-cold` |
| Cold decompression, cycles per 4 KB page (seeds 1 to 3) | mean 147.4, 153.4 and 157.4 (about 26 to 28 B per cycle), slowest page 179, 181 and 183 | 256 (16 B per cycle) for every page | `make test-cold` |
| Line and branch coverage of the RTL over the top-level tests in Verilator (Verilator's line and branch points, no exclusions) | 98.3 % of lines, 97.3 % of branches | 90 % each | `make coverage` |
| Cover points of the test plan (`dv/tests/cover_points.txt`) reached by the same 112 runs | 50 of 50 | every one | `make coverage` |
| Worst setup slack of the whole design, slow corner, 3.125 ns, estimated wire loads, paths built with a 10 % derate (1,033,447 cells, 233 macros), over the run's own timing and the written netlist timed again | +52.2 ps, none of 243,423 endpoints failing in either timing | 0 | `make synth` |
| The same without wire loads | +515.5 ps | 0 | `make synth` |
| The same with estimated wire loads and no derate | -427.7 ps (6,503 of 243,423 endpoints, listed) | 0 | `make synth SYNTH_DERATE=0` |
| Layout of `imc_memport` at its shipped size: worst setup and hold slack at WC and BC (3.125 ns), router DRC violations, unrouted nets | setup +246.4 / +622.9 ps, hold +7.0 / +3.8 ps, 0, 0 (35,751 cells, 4,496 um2, 51.9 %, 4 min) | no negative slack, 0, 0 | `make pnr PNR_UNITS="memport alloc"` |
| The same, `imc_alloc` at its shipped size | setup +557.9 / +810.7 ps, hold +16.2 / +5.9 ps, 0, 0 (34,195 cells, 4,796 um2, 49.0 %, 4 min) | no negative slack, 0, 0 | `make pnr PNR_UNITS="memport alloc"` |
| Layout of `imc_ingress` at `TRACKERS=8 RESERVED=1` (past 40,000 cells at shipped size) | setup +696.7 / +852.1 ps, hold +21.3 / +11.0 ps, 0, 0 (57,928 cells, 22,755 um2, 47.7 %, 7 min) | no negative slack, 0, 0 | `make pnr PNR_UNITS="ingress"` |
| Equivalence of each unit's synthesized netlist to its RTL at shipped size | all 8 units proved: `imc_hot` (234,498 cells, 2,854 s), `imc_xlat` (136,627 cells, 536 s) and `imc_ingress` (200,558 cells, 356 s) on this tree, the other five on earlier commits with the same RTL (28,384 to 382,585 cells, 6 s to 184 s each) | every unit proved | `make equiv-synth UNIT=name` with `make equiv`, and `make equiv-units` |
| Equivalence of the routed netlists above to their RTL | `imc_ingress` (`TRACKERS=8 RESERVED=1`) proved in 521 s on this tree; `imc_memport` in 14 s and `imc_alloc` in 18 s on an earlier commit with the same RTL | every routed unit proved | `make equiv UNIT=name NETLIST=path` |
| Top-level test `partition` on the synthesized whole design, every flop starting at x | passed, 62,467 cycles as in RTL, image clean (473 s) | passes | `make gate-test` |
| Top-level test `cold_read` on the same netlist, every flop starting at x | passed, 17,051 cycles as in RTL (133 s) | passes | `make gate-test` |
| Control outputs of the same netlist from x, 20 reset cycles, then 2,000 cycles idle | every one known, and the RTL without reset fails the check first (12 s) | every one known | `make gate-reset` |

The synthesis, gate-level and `imc_ingress` layout figures above were run on this tree, and so
were the equivalence proofs of `imc_hot`, `imc_xlat` and `imc_ingress` and of the routed
`imc_ingress`, the only units whose RTL changed. The layouts of `imc_memport` and `imc_alloc`, and
the equivalence proofs of the other units, ran on earlier commits with the same RTL of those units,
and doc/synthesis.rst gives them with their commits, as it does the layout of `imc_regs` and the
failed one of `imc_cold`. The layout rows give WC before BC, and the wall clock of each run on a
machine shared with other work. `imc_xlat`, `imc_hot`, `imc_migrate` and the whole block are not
laid out.

The formal proofs and their results are in doc/formal.rst (`make formal`). The responses,
page-lock and grant-bound proofs close by induction, and the chunk-ownership proof is bounded.
The models of the page lock protocol and their state counts are in doc/page_lock_model.rst
(`make model`).

## Known issues

| Issue | Reason or figure |
| --- | --- |
| The chunk-ownership proof in `make formal` is bounded at 26 cycles from reset, which holds the closing write of the saved image and one allocation, and its deliberate test bug F5 (a merge of a held buddy) is not caught there | The step tasks that carry the proof over allocations and frees at one frame take about 50 minutes each, so they ran by hand only and have not run since the closing write was added, and their induction misses an operation that starts before the previous one's last B; `step_free` caught F5 by hand (doc/formal.rst) |
| The responses and page-lock proofs run on port 0 with two IDs, two pages and three trackers; the grant bound is proved for weights that stay unchanged during a wait | The sizes at which the inductions close in minutes (`make formal`) |
| The top-level test `grant_waits` checks fill and write waits against the specification's F_t and B_t only, which are far above what it sees | The bounds are loose (worst fill wait 123 cycles against 122,549, worst write 151 against 410,960 on seed 1), and its other tenants keep more requests in the block than B_t's conditions allow (doc/test_plan.rst) |
| The bound checkers add about 20 to 30 % to each top-level test in the simulator | Measured by hand over ten tests (doc/formal.rst, Cost); not yet tuned |
| The checkers' deliberate test bugs S1 to S4 are not run in CI | `dv/scripts/sva_bugs.py` caught all four once by hand; it takes about 2.5 minutes |
| The cold codec at one lane does not route | After three attempts: 620 router DRC violations on M4 and M5 in the last (23 shorts), after which the final report refused 25 touching nets and wrote no slack; the first left 478 on M4 at the pins of two macros that the placer put 2.6 um apart with their pins facing, and a second with the macros in columns left 1,319 (doc/synthesis.rst, Layout) |
| `imc_xlat`, `imc_hot` and `imc_migrate` are not placed and routed | Each is past 40,000 cells and its top has no size parameter; their sizes are package constants that set widths across the unit, and `imc_migrate` holds a whole cold codec of four lanes |
| `imc_ingress` and `imc_cold` are laid out above 40,000 cells | With 8 trackers `imc_ingress` has 42,755 cells, because its port fronts and buffers are about 38,000 cells alone; one lane, the smallest build of `imc_cold`, has 60,280 |
| The layout of each unit counts its port delays from the clock at one of its registers | The skew between that register and the others counts against every port path (282 ps of tree skew in `imc_ingress`, whose hold repair added 1,902 buffers); the whole block has not been laid out |
| Cold compression one page at a time, start after the done pulses, takes up to 1,028 cycles per generated page | The drain of the last sequence adds to each page; with the early start of doc/cold_codec.rst the rate is 1,024 (`make test-cold`) |
| One tenant alone reaches about 0.6 translation lookups per cycle | Three lookups in flight per tenant; four tenants together reach about 0.93 |
| After a failed record or buddy read, a freed chunk stays unmerged, and its frame charged, until it is allocated and freed again | No read is retried; lists, free bytes and charges stay exact (`tb_alloc`) |
| A rewrite of a tenant that reserves while one of its demotions holds both its new and its old chunks may be refused | The demotion's carved frames are charged before its free, so USAGE can exceed QUOTA in that window (design-review finding 8, partly fixed) |
| One-line reads keep their weights up to about 0.9 beats per cycle, not up to the port's full rate | At ARREADY 95 % (0.95 beats per cycle) the tenants get 11.41, 22.62, 33.73 and 32.24 % at weights 1 to 4 (`weighted_lines_port95`, listed in `dv/tests/known_issues.txt`), while at 0.90 the weight-4 tenant still gets 38.1 to 38.6 % (`weighted_lines_port90`, `make measure-weights`). Two stages that pass one request per cycle give every tenant with work an equal turn: the translation cache's hand-over of answers to the hot unit, and the one burst per cycle that enters the hot unit's read request stages (each generator also spends a load and an issue cycle on a one-line read). The request slots, the trackers and the memory port's read slots were not the limit there (memport.rst, Tenant arbitration). After two attempts (64 request slots, then offers only to tenants with room) this is listed |
| A failure of any kind of a test listed in `dv/tests/known_issues.txt` counts as the known failure | The test runner matches known issues by test name only, so a hang or a data mismatch in such a test would also be reported as known |
| Weights give their shares only while the tenants keep requests waiting at the memory port | Tenants limited by their own requests in flight (for example four 16-line reads each with the DRAM's read data channel the bottleneck) share by what they keep in flight, 24.70, 25.22, 25.06 and 25.02 % at weights 1, 2, 3 and 4, and 24.27, 25.33, 25.33 and 25.07 % with four 16-line writes each at a write latency of about 500 cycles; at weights 15, 1, 1, 1 with four reads and four writes in flight per tenant, tenant 0 gets 67.60 % against the 83.33 % of its weight (memport.rst, Tenant arbitration and Verification; phases `flight`, `wlong` and `mixed15` of `tb_memport`, `make test-memport`; design-review findings 55 and 74) |
| The hot unit's unit test `reserve` misses its own bound | On this tree the simulator's seed 4 saw 205 cycles against 200, and the other seven runs of `make test-hot` stayed at 190 or below. The bound counts the R data of the reads in flight when the read starts, but the testbench's memory returns a beat of any due burst at random, so it has no finite worst case; a memory model that returns bursts in grant order is needed before the bound can be derived |
| No test forces the two rarest cases of a hold: an old-line answer of a held tenant that arrives after the hold has ended, and an old-line request waiting to be handed over in the hold's first cycle | The assertions `a_old_expected` and `a_held_no_old` check both in every run, and `held_partial` in `tb_hot` and `held_stress` (top level) run holds with old-line reads out, but no run is known to have met either case (doc/design_review.rst, findings 94 and 95) |
| The top-level held tests judge a hold from the ports only | `held_stress` counts writes that waited on a late entry fill, but cannot show how often a tenant was held or how many lines went again; `tb_hot` checks those inside the unit (doc/test_plan.rst) |
| A held tenant's partial lines wait until every old-line read it had out before the hold has come back | The answers of those reads are thrown away, and a new old-line read of the tenant could otherwise meet one of them; the wait can take the tenant's turn at the memory port (doc/hot_codec.rst, Known limits) |
| A write gather of a request that overflows is not closed at once | That request's last response can come up to 256 cycles late (doc/hot_codec.rst, Known limits) |
| The memory port's per-channel borrow pointers have no test of their own | Only `a_two_level_equal` in `tb_memport` checks the borrower order; the grant proof takes the weights as fixed before the wait, and a weight write is checked in simulation only (phase `clamp`) |
| The memory port's grant bound holds per tenant, not per request | A tenant's own write grants draw on the deficit its reads need; the fill bound assumes the tenant has no write waiting at the port |
| The top-level test `fg_behind_bg` does not fail on the memory port from before the per-class paths | Its stimulus never made a job's fill wait at the limiter; the fault is shown by the translation cache's unit test `test_job_fill_held` |
| The reservation's bound of one frame per 4 KB allocated is argued, not proven | Random jobs in `tb_alloc` check it |
| A scan clears whole words of 64 regions, also regions outside every enabled partition | The clear is a flag per word, so that marks keep the bit RAM's only write port; such regions are only marked while partitions or enables change |
| A rewrite's write-out waits until the whole chunk is packed | About 7 cycles per page (doc/migrate.rst) |
| The synthesized netlist started from x carries x in some flops that the RTL keeps known | A trace of the gate-level `cold_read` run saw these go x after reset, none of which stopped a test: the scanner's `rec_kept_r` (set from a compare with the unreset `rec_region_r`) and `walk_hi_r`, `u_access.write_meets_read_r`, the allocator's `check_hit_r` and the hot bits' `wr_word_r` and `wr_mask_r`. Each is reloaded before it is used, so the RTL does not depend on it; a test that reads one of them earlier on the netlist could fail from x (doc/synthesis.rst) |
| Top-level test `measure_scan` is above the specification's scan-time formula | 306,885 cycles (entries cached) and 314,904 (not cached) for 256 candidate regions whose 256 demotions bound the scan, 4.1 and 5.3 % above the formula, whose demotion time D (1,130 cycles) was measured with demotions back to back (`make measure-scan`) |
| The job-duration and parked-request bounds of the specification are derived, not measured or proven | They are far above what any test sees (a promotion 308,189,307 cycles at weights 1); `make formal` proves the background turn's (K + 1)N_t + 1 bound for a request that stays ready, and the limiter's claims are checked in simulation only (`tb_memport`) |
| The top-level tests `job_starve_other` and `job_starve_own` do not fail on the memory port from before the background turn | No load was found that lets one tenant keep the port busy (at most about 0.46 lines per cycle), so its jobs were never held back; the turn's fault shows in `tb_memport` and in the grant proof's deliberate test bug F6 (doc/test_plan.rst) |
| Without the derate the whole design misses the clock | -427.7 ps on 6,503 endpoints (`make synth SYNTH_DERATE=0`): 2,048 from the hot read generators into the read scheduler's burst table and more into its beat counts, about 1,100 from the memory port's read admission flop into its read slot table, pool and queue and into job and miss-register state (worst -427.7 ps), about 2,200 from the translation cache's first lookup stage into its tags (-91.1 ps or better), the hot commit stage's head registers into the write burst entries (-171.5 ps), the ingress response pick into its read buffers, and the migration decoders and cold parsers. The memory port and cache paths met or missed by at most 55.0 ps in the previous run of the same RTL of those units, so the margin moves by hundreds of ps from run to run. With the default derate the whole design meets. `imc_memport`, `imc_hot`, `imc_xlat`, `imc_ingress` and `imc_migrate` alone also miss without the derate, by 87.3, 35.4, 28.9, 268.8 and 152.5 ps (`make synth-units SYNTH_DERATE=0` for memport and migrate on an earlier commit with their RTL, `make synth-unit UNIT=name SYNTH_DERATE=0` for the others) |
| `imc_cold` synthesized alone misses the clock when its written netlist is timed again | -64.3 ps on 89 endpoints from the copy stage's `b_pos_r` into the parser's `window_r` in one lane, where the run's own report gives +130.0 ps (`make synth-unit UNIT=cold`, new since the summary times the written netlist again). The same logic meets in the whole design (`make synth`) |
| `imc_ingress` misses the clock as a unit without the derate | -268.8 ps on 161 endpoints from the input `i_shared_trk_cap`, which is a flop of `imc_regs` at the top level, where the same endpoints miss by 26.7 ps at most (`make synth-unit UNIT=ingress SYNTH_DERATE=0`) |
| The bound checker's background bounds have no deliberate test bug that fires in a top-level test | With the turn removed on a copy, the top-level tests still passed, because no top-level load holds a job back (as for `job_starve_other`); the turn's removal is caught by `tb_memport` and by the grant proof's F6 (`make formal`) |
| Which job ends set a region's hot bit has no unit test of its own | The top-level scanner and cold tests exercise it; `tb_scan` drives the set lanes directly |
| Mutant equivalence proofs use eqy | The team's equivalence tool compares netlists against RTL and was not tried on RTL pairs |
| Mutant M025 is waived | Its reset value never reaches an output, and the equivalence proof stays undecided because a job can wait longer than any bounded depth |

## Documents

| Document | Contents |
| --- | --- |
| doc/interface.rst | Ports, host address space, mapping entry, hot and cold layouts, line encoding, DRAM layout, ordering outcomes, cold pages, demotion, epochs, page release, tenant isolation bounds, errors, reset, flush |
| doc/registers.rst | APB register map and commands |
| doc/allocator.rst | Allocator DRAM formats, charging and reservations |
| doc/architecture.rst | Microarchitecture |
| doc/page_lock_model.rst | Murphi models of the page lock protocol, their decisions and findings |
| doc/formal.rst | Formal proofs, their sizes, depths, assumptions and results |
| doc/design_review.rst | Findings of the design reviews and the tests that cover them |
| doc/test_plan.rst | Top-level tests and cover points |
| doc/synthesis.rst | Synthesis flow, constraints, timing results and the layout of the units |
| doc/ingress.rst, doc/xlat.rst, doc/hot_codec.rst, doc/migrate.rst, doc/memport.rst, doc/cold_codec.rst | Unit notes |
| tools/README.rst | Which tool runs each step |

## Build and test

The test command is `make -j $(nproc) --output-sync=target ci`, which runs `lint`, `test`, `elab`,
`mutants`, `formal` and `coverage`. CI calls it through `.ci/run` on a clean clone. It needs the
simulator and synthesis tool listed in tools/README.rst, Verilator 5.052 with
`verilator_coverage`, slang, SymbiYosys with Yosys (and its `read_slang`), ABC and Yices, and
Python 3 with the `lz4` package.

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on each shipped build (`rtl/imc.f`, `rtl/imc_cold.f`) and on the testbench |
| `make test` | Unit testbenches and top-level tests, in the simulator and in Verilator |
| `make elab` | Synthesis read of each build: no latch, loop, undriven or multiply driven net |
| `make mutants` | The one-line faults of `dv/mutants/mutants.tsv` against their unit tests |
| `make formal` | The four SymbiYosys proofs at small sizes, their cover runs and their deliberate test bugs (doc/formal.rst) |
| `make coverage` | Line and branch coverage of the RTL over the top-level tests in Verilator, against 90 %, and the test plan's cover points (`dv/tests/cover_points.txt`), each of which a run must reach |
| `make model` | The Murphi models (outside CI, needs the rumur package) |
| `make synth`, `make synth-unit UNIT=name` | Synthesis and timing at the ASAP7 slow corner (outside CI) |
| `make pnr`, `make pnr-unit UNIT=name` | Place and route of the units at the slow and fast corners, two at a time (outside CI) |
| `make equiv UNIT=name NETLIST=path [PARAMS=...]`, `make equiv-units` | Equivalence of a netlist to the unit's RTL (outside CI) |
| `make gate-test`, `make gate-reset` | Top-level tests on the synthesized netlist, and its control outputs after reset from x (outside CI) |
| `make measure-latency`, `make measure-share`, `make measure-weights`, `make measure-churn-share`, `make measure-churn-promote`, `make measure-job-rate`, `make measure-scan` | The latency, fairness, weighted share, job rate and scan time figures above |

### CI

`.ci/run` installs the Python package, checks that the tools are on the path and runs the test
command on a clean clone with one make job per core. The runners of the top-level tests, the
proofs and the mutants take their job slots from make's jobserver, so the whole run keeps to
`-j` however the work falls between the targets. The simulator keeps each compiled design under
`build/sim-cache`, and every later run of the same sources starts from it.

The longest chain is the top-level testbench's Verilator build, its runs and then coverage, so
`ci` starts that build first. It compiles with jobs of its own (one per core, at most one per
3 GB of memory) in a session of its own, because the kernel shares the cores between sessions
before it shares them between processes. The proofs start next, the longest limit first, then
the top-level runs in the simulator and the mutants, those of the slowest unit targets first.

The largest file of that build holds the testbench's initial blocks, with every test inlined
into one coroutine of about 12 MB of C++. With the scanner, job and fence tests added, gcc took
over 45 minutes of CPU time on it at `-Os`, so `dv/dv.mk` now compiles that one file at `-O0`
without the precompiled header and everything else at the default level. The whole build then
took 5 minutes here, and six top-level tests in Verilator took between 2 and 37 s each.

| Run | Wall clock | Load average (1 min) at start | Result |
| --- | --- | --- | --- |
| `.ci/run` (`make -j 8 --output-sync=target ci`) on a clean clone with an empty HOME, on an earlier tree | 33 m 54 s | not recorded | passed |
| `.ci/run` on a clean clone of an earlier tree with an empty HOME | 28 m 40 s | 0.5 | passed: 13 formal runs with none failed (F5 a listed known issue), 34 mutant rows killed, 68 top-level tests in each simulator with the 5 listed known issues failing as listed |
| `.ci/run` on a clean clone of an earlier tree with an empty HOME, shared with its sign-off runs | 48 m 45 s | about 10 | passed: 14 formal runs with none failed (F5 a listed known issue), 61 mutant rows killed (M008 and M025 waived, M006, M007, M021, M031, M034 and M036 left the table because no line holds their old text), 95 top-level tests in each simulator with the one listed known issue (`weighted_mixed`) failing as listed, cover points 50 of 50, coverage 98.0 % of lines and 97.3 % of branches |
| `.ci/run` on a clean clone of an earlier tree (commit 54639c6) with an empty HOME | 14 m 13 s | 1.0 | passed: 14 formal runs with none failed (F5 a listed known issue), 61 mutant rows killed (M008 and M025 waived; M006, M007, M021, M031, M034 and M036 left the table because no line holds their old text), 102 top-level tests in each simulator with none failing, cover points 50 of 50, coverage 97.8 % of lines and 97.2 % of branches |
| `.ci/run` on a clean clone of this tree's RTL and tests with an empty HOME, after a first run had failed while it shared the machine with three equivalence proofs and two syntheses (a compiler killed for memory, a proof past its time limit) | 21 m 42 s | 0.1 | passed: 14 formal runs with none failed (F5 a listed known issue), 61 mutant rows killed (M008 and M025 waived; M006, M007, M021, M031, M034 and M036 left the table because no line holds their old text), 111 top-level tests in each simulator with the one listed known issue (`weighted_lines_port95`) failing as listed, cover points 50 of 50, coverage 98.3 % of lines and 97.3 % of branches |

The first run shared the machine with other work, and the second only with a testbench lint and
two top-level tests. The third shared it with the sign-off runs of its tree and took 48 m 45 s
against the half hour that CI aims at. The fourth shared it with the sign-off runs of its tree
(whole-design and unit synthesis, two gate-level tests and three equivalence proofs), and the last
ran alone.
