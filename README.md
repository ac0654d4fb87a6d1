# Sunstone-IMC

Sunstone-IMC is an inline memory compression controller for a CXL Type-3 memory expander. Four
tenants reach it through their own 512-bit AXI4 ports. Every 4 KB host page is translated
through a mapping table in DRAM, cached on chip, to a compressed layout, and the block reaches
DRAM through one 512-bit AXI4 master. It is written in SystemVerilog for one 320 MHz clock, with
ASAP7 as the reference flow.

```
 tenant ports 0..3 (AXI4)
        |
 +------v------+  dispatch  +-----------+  entry   +-----------+
 | imc_ingress |----------->| imc_xlat  |--------->|  imc_hot  |
 | trackers,   |<-----------| entry     |<---------| line      |
 | page locks, |  done/park | cache,    |  field   | codec,    |
 | buffers     |            | miss regs |  updates | slots     |
 +------+------+            +-----+-----+          +-----+-----+
   park |  ^ holds                |                      |
 +------v------+  alloc/free +----+------+               |
 | imc_migrate |------------>| imc_alloc |               |
 | 2 x 4 KB    |             | buddy     |               |
 | job buffers |             | lists     |               |
 +------+------+             +-----+-----+               |
        |                          |                     |
 +------v--------------------------v---------------------v-----+
 | imc_memport: slot classes, deficit round robin over tenants, |
 | background limiter, AXI4 master                              |
 +------------------------------+-------------------------------+
                                | DRAM (AXI4)
 APB <--> imc_regs: registers, commands, counters, interrupt
 imc_cold: four-lane LZ4 codec, built and tested alone, not yet in imc_top
 imc_migrate_scan: access bits and epoch scanner, built and tested alone, not yet in imc_migrate
```

## What works

- Four AXI4 slave ports with partition checks (SLVERR on the offending port only), disabled
  tenants, FIXED and exclusive handling, INCR, WRAP and narrow bursts, and per-ID order.
- 96 trackers (16 per tenant, a programmed cap on the shared 32), the page lock table with
  line-range conflicts, holds and the acceptance bypass, and 64-line read and write buffers per
  tenant.
- The translation cache: 8 ways, 1,024 entries, per-tenant way masks, pseudo-LRU, 16 miss
  registers (3 per tenant, 4 for jobs), write-back ordering, atomic field updates, flush and
  table initialization.
- Hot pages: the base-plus-delta line codec at one line per cycle, coalesced slot reads, masked
  slot writes, zero lines, exceptions, read-modify-write for partial strobes, and overflow parking,
  with the write path split per tenant so one tenant's held updates never stop another's writes.
- Rewrite-to-hot jobs for HOT and ZERO pages (overflow relayout, first nonzero write to a ZERO
  page) on two 4 KB buffers under the page hold, with merged parked writes, commit after every B,
  and a clean abort on an error response or a malformed cold block. A promotion answers its
  parked reads from the decompressed blocks before it commits, and one refused for quota leaves
  the page COLD.
- Demotion jobs that compress a HOT page into four LZ4 blocks (zero blocks without a chunk, raw
  blocks above 512 B) and give up if it saves no space or a request waits, one buffer at a time.
  Job writes ask for every burst back to back.
- The buddy allocator: free lists in DRAM with doubly linked headers, frame records, splitting
  and coalescing, per-tenant frames, quotas charged by whole frames with reservations, watermarks
  and the low-space interrupt, flush to the control block and RESTORE. A metadata error leaves
  every chunk on a list or with its owner, with free bytes and charges exact.
- The memory port: 64 read and 32 write slots with class reservations, one deficit round robin
  over tenants for every class with a stated grant bound, one path per traffic class (a fill path
  per tenant), and the background limiter counted at R and W, admitting a read and a write every
  cycle.
- APB registers, commands (INIT, FLUSH with quiescing, RESTORE, RESUME), 64-bit per-tenant
  counters, the interrupt, and the C header `sw/include/imc_regs.h`.
- The cold codec (imc_cold) as a unit: four compressor and four decompressor lanes writing and
  reading the LZ4 block format, with the compressor taking the next page while it finishes the last.
- The epoch scanner (imc_migrate_scan) as a unit: access bits of every 256 KB region in 32
  register-file macros, marked at one request per cycle, the epoch timer and command, skipped
  epochs, token budgets, and no-allocate lookups that queue demotions of HOT pages. Its registers
  (EPOCH_CYCLES, EPOCH_COUNT, EPOCH_SKIPPED, SCAN_BUSY, DEMOTE_TOKENS, TOKENS_LEFT) are in imc_regs.

Not built yet: cold pages in the top level (promotion and demotion, and the epoch scanner inside
the migration engine), the page release command, coverage figures and place and
route.

## Measured results

| Figure | Result | Target | Measured by |
| --- | --- | --- | --- |
| Idle hot-read hit, cycles added to the DRAM model's 64 | 15 | at most 16 | `make measure-latency` |
| Share of memory-port beats, four tenants saturating random reads, equal weights, 100,000 cycles | 25.32, 25.02, 24.94, 24.72 % | 25 % +/- 3 % each | `make measure-share` |
| Rewrite job of a 4 KB page (1 KB relaid out as raw 4 KB), default BG_SHARE, no host traffic | 426 cycles per page; its background traffic spans 547 cycles for 17 R and 65 W beats, and the 64 W beats of the new chunk spread over 121 cycles | none | `make measure-job-rate` |
| Cold compressor output on the generated pages against lz4 default block compression | 168,024 B against 163,928 B (1.025) | within 10 % | `make cold-size` |
| Cold compression, cycles per 4 KB page with pages back to back (seeds 1 to 3) | 1,024 for every page | 1,024 (4 B per cycle) | `make test-cold` |
| Cold decompression, cycles per 4 KB page (seed 1) | mean 147.4 (about 28 B per cycle) | 256 (16 B per cycle) | `make test-cold` |
| Worst setup slack of the whole design, slow corner, 3.125 ns, with estimated wire loads, paths built with a 10 % derate | +183.6 ps (no failing endpoint) | 0 | `make synth` |
| The same without wire loads | +606.9 ps | 0 | `make synth` |
| Worst setup slack of the cold codec alone, the same flow | -45.1 ps (7 endpoints, +117.8 ps without the derate) | 0 | `make synth-unit UNIT=cold` |

The synthesis figures are from one run each on the tree of this release. The worst paths of
`make synth` run from the reset input into a job's beat count in the migration engine (+183.6 ps),
from the allocator's control state into its list counts (+206.0 ps) and from the line position of
the hot read scheduler into its credits and burst table (+216.5 ps and up). doc/synthesis.rst
lists them and the derate. The models of the page lock protocol and their
state counts are in doc/page_lock_model.rst (`make model`).

## Known issues

| Issue | Reason or figure |
| --- | --- |
| Synthesis timing with estimated wire loads meets only with the 10 % derate | Without it the whole design missed by 259.7 ps on the allocator's list counts and the hot read scheduler (`make synth SYNTH_DERATE=0`); no path is checked after placement because place and route has not run |
| The cold codec alone misses the clock with the derate | -45.1 ps on 7 endpoints of the decompressor's parser, from its token state into the bytes in hand and the chunk register (`make synth-unit UNIT=cold`); it met with +117.8 ps without the derate, and after two attempts the parser was not cut again |
| Cold compression one page at a time, start after the done pulses, takes up to 1,028 cycles per generated page | The drain of the last sequence adds to each page; with the early start of doc/cold_codec.rst the rate is 1,024 (`make test-cold`) |
| Top-level tests `model_back_to_back_jobs` and `model_repeated_parking` fail | They need cold pages and an epoch command, which are not built yet; they stay in the regression as known issues |
| One tenant alone reaches about 0.6 translation lookups per cycle | Three lookups in flight per tenant; four tenants together reach about 0.93 |
| An allocator write answered with an error is not sent again, so if it did not land, a later pop or merge can follow a stale header or record | Found by reasoning; the allocator's DRAM model lands every write whose B it fails, so no test shows it |
| After a failed record or buddy read, a freed chunk stays unmerged, and its frame charged, until it is allocated and freed again | No read is retried; lists, free bytes and charges stay exact (`tb_alloc`) |
| A job whose allocation fails on a metadata read error counts ERR_SPACE, not ERR_MEMORY | The allocator's answer carries only `ok` |
| The hot unit has one read and one write path to the memory port for all tenants | A burst waiting for its tenant's turn delays other tenants' bursts behind it, within the grant bound; the specification's write bound counts it |
| The whole-design synthesis figures predate the per-class and per-tenant paths | `make synth` was not run again; the memory port, translation cache and hot unit were, and meet with estimated wire loads (+51.0, +11.6 and +52.6 ps, `make synth-unit`) |
| The memory port's grant bound holds per tenant, not per request | A tenant's own write grants draw on the deficit its reads need; the fill bound assumes the tenant has no write waiting at the port |
| The reservation's bound of one frame per 4 KB allocated is argued, not proven | Random jobs in `tb_alloc` check it |
| The epoch scanner keeps one lookup in flight, so a page it looks up costs a lookup's round trip | Answers carry no page number and the scanner has one lookup id (doc/migrate.rst, Epoch scanner) |
| A scan clears whole words of 64 regions, also regions outside every enabled partition | The clear is a flag per word, so that marks keep the bit RAM's only write port; such regions are only marked while partitions or enables change |
| A job's write channel drops valid between bursts and may lose deficit | The 64 W beats of a rewrite job's 4 KB chunk spread over 121 cycles with no other traffic (`make measure-job-rate`) |
| A tenant's own foreground reads hold back its rewrite jobs | With a 4-cycle DRAM and 16 reads in flight on one port, a failed job's parked write waited about 20,000 cycles, until the reads stopped (`err_memory_two_paths`, found while building it); not measured at the normal DRAM latency |
| Mutant equivalence proofs use eqy | The team's equivalence tool compares netlists against RTL and was not tried on RTL pairs |
| Mutant M025 is waived | Its reset value never reaches an output, and the equivalence proof stays undecided because a job can wait longer than any bounded depth |
| CI takes about 12 minutes, over its ten-minute aim | Both simulators run the whole top-level regression |
| The grant bound proof is not decided, and its deliberate test bug F4 is not caught | PDR and BMC run out of time at a wait of N cycles at every size tried (`make formal`) |
| The responses, page-lock and chunk-ownership proofs are bounded at 9, 12 and 20 cycles | Deeper runs did not finish on the shared machine; doc/formal.rst says what each depth holds (`make formal`) |
| `make formal` takes 27 minutes on the shared machine | Two runs sit at their 1,200 s limits (`make formal`) |
| The proofs' concurrent assertions have run in five top-level tests in Verilator and twelve in the simulator, not the whole regression | The Verilator build took most of the session on the shared machine |

## Documents

| Document | Contents |
| --- | --- |
| doc/interface.rst | Ports, host address space, mapping entry, hot layout and line encoding, DRAM layout, ordering outcomes, errors, reset, flush |
| doc/registers.rst | APB register map and commands |
| doc/allocator.rst | Allocator DRAM formats, charging and reservations |
| doc/architecture.rst | Microarchitecture |
| doc/page_lock_model.rst | Murphi models of the page lock protocol, their decisions and findings |
| doc/formal.rst | Formal proofs, their sizes, depths, assumptions and results |
| doc/design_review.rst | Findings of the design reviews and the tests that cover them |
| doc/test_plan.rst | Top-level tests and cover points |
| doc/synthesis.rst | Synthesis flow, constraints and timing results |
| doc/ingress.rst, doc/xlat.rst, doc/hot_codec.rst, doc/migrate.rst, doc/memport.rst, doc/cold_codec.rst | Unit notes |
| tools/README.rst | Which tool runs each step |

## Build and test

The test command is `make -j 4 --output-sync=target ci`, which runs `lint`, `test`, `elab`,
`mutants` and `formal`. CI calls it through `.ci/run` on a clean clone. It needs the simulator and
synthesis tool listed in tools/README.rst, Verilator 5.052, slang, SymbiYosys with Yosys (and its
`read_slang`), ABC and Yices, and Python 3 with the `lz4` package.

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on each shipped build (`rtl/imc.f`, `rtl/imc_cold.f`) |
| `make test` | Unit testbenches and top-level tests, in the simulator and in Verilator |
| `make elab` | Synthesis read of each build: no latch, loop, undriven or multiply driven net |
| `make mutants` | The one-line faults of `dv/mutants/mutants.tsv` against their unit tests |
| `make formal` | The four SymbiYosys proofs at small sizes and their deliberate test bugs (doc/formal.rst) |
| `make model` | The Murphi models (outside CI, needs the rumur package) |
| `make synth`, `make synth-unit UNIT=name` | Synthesis and timing at the ASAP7 slow corner (outside CI) |
| `make measure-latency`, `make measure-share`, `make measure-job-rate` | The latency, fairness and job rate figures above |
