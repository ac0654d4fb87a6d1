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
 imc_cold: four-lane LZ4 codec, inside imc_migrate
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
  slot writes, zero lines, exceptions, read-modify-write for partial strobes, and overflow parking.
- Rewrite-to-hot jobs (overflow relayout, first nonzero write to a ZERO page, promotion of a COLD
  page) on two 4 KB buffers under the page hold, with merged parked writes, commit after every B,
  and a clean abort on an error response or a malformed cold block. A promotion answers its
  parked reads from the decompressed blocks before it commits, and one refused for quota leaves
  the page COLD.
- Demotion jobs that compress a HOT page into four LZ4 blocks (zero blocks without a chunk, raw
  blocks above 512 B) and give up if it saves no space or a request waits, one buffer at a time.
  Job writes ask for every burst back to back.
- The buddy allocator: free lists in DRAM with doubly linked headers, frame records, splitting
  and coalescing, per-tenant frames, quotas charged by whole frames with reservations, watermarks
  and the low-space interrupt, flush to the control block and RESTORE.
- The memory port: 64 read and 32 write slots with class reservations, one deficit round robin
  over tenants for every class, and the background limiter counted at R and W.
- APB registers, commands (INIT, FLUSH with quiescing, RESTORE, RESUME), 64-bit per-tenant
  counters, the interrupt, and the C header `sw/include/imc_regs.h`.
- The cold codec (imc_cold): four compressor and four decompressor lanes writing and reading the
  LZ4 block format, shared by the two migration buffers.
- Page release (CTRL.RELEASE): a tenant hands a range of its pages back, each HOT or COLD page
  becoming ZERO with its chunks freed by a job under the page hold, one page at a time, with no
  quota check, a done status and interrupt, and the RELEASED_PAGES counter.

Not built yet: the connection of the epoch registers to the scanner inside imc_migrate (so no
page becomes COLD in the top level yet), formal proofs, coverage figures and place and route.

## Measured results

| Figure | Result | Target | Measured by |
| --- | --- | --- | --- |
| Idle hot-read hit, cycles added to the DRAM model's 64 | 15 | at most 16 | `make measure-latency` |
| Share of memory-port beats, four tenants saturating random reads, equal weights, 100,000 cycles | 25.01, 25.01, 25.01, 24.98 % | 25 % +/- 3 % each | `make measure-share` |
| Cold compressor output on the generated pages against lz4 default block compression | 168,024 B against 163,928 B (1.025) | within 10 % | `make cold-size` |
| Cold compression, cycles per 4 KB page (seeds 1 to 3) | mean 1,024.1 to 1,025.0, worst 1,028 | 1,024 (4 B per cycle) | `make test-cold` |
| Cold decompression, cycles per 4 KB page (seed 1) | mean 147.4 (about 28 B per cycle) | 256 (16 B per cycle) | `make test-cold` |
| Rewrite job with no host traffic, cycles per 4 KB page (AWs of all bursts back to back) | 433.0 (426.0 before), 65 W beats over 152 cycles | none stated | `make measure-job-rate` |
| Worst setup slack of the whole design, slow corner, 3.125 ns, with estimated wire loads | -76.9 ps (21 endpoints) | 0 | `make synth` |
| The same without wire loads | +472.3 ps | 0 | `make synth` |

The synthesis figures are from one run on the tree of this release, and doc/synthesis.rst lists
the paths that fail with wire loads. The models of the page lock protocol and their
state counts are in doc/page_lock_model.rst (`make model`).

## Known issues

| Issue | Reason or figure |
| --- | --- |
| Cold compression misses 4 B per cycle by up to 4 cycles per page | Worst 1,028 cycles per page after two attempts (`make test-cold`); the last sequence passes through the encoder after the last position |
| Synthesis timing with estimated wire loads fails on a few paths | -76.9 ps for the whole design (`make synth`), on the first stage of the hot encoder inside the migration engine (fan-out of word 0) and the allocator's list counts; every path meets without wire loads, and none is checked after placement because place and route has not run |
| Top-level tests `model_back_to_back_jobs` and `model_repeated_parking` fail | They need cold pages and an epoch command, which are not built yet; they stay in the regression as known issues |
| A background request held by the limiter blocks later foreground requests of the same requester | Only the translation cache mixes both (job lookups); found by the memory port's unit test |
| Mixed background reads and writes are admitted at most every other cycle | Cost of the limiter's timing fix |
| One tenant alone reaches about 0.6 translation lookups per cycle | Three lookups in flight per tenant; four tenants together reach about 0.93 |
| A field update of a tenant whose three miss registers are busy holds the hot unit's update port for all tenants | Found by the translation cache's designer; not measured |
| ERR_MEMORY counts once when the hot unit and a job report a memory error of one tenant in the same cycle | Found by reading the top level; no test shows it |
| After a metadata error the chunk of the failed allocation is lost until the next INIT | Found by the allocator's unit test |
| The reservation's bound of one frame per 4 KB allocated is argued, not proven | Random jobs in `tb_alloc` check it |
| A request still in a port's queue is not seen as waiting by a job's hold | A demotion can then commit, and the request parks for a promotion; found by reading the ingress |
| Job counters of one tenant count once when both migration buffers report the same counter in one cycle | The engine gives counts of 0 to 2, but the register unit takes one event per counter and cycle |
| Mutant equivalence proofs use eqy | The team's equivalence tool compares netlists against RTL and was not tried on RTL pairs |
| Mutant M025 is waived | Its reset value never reaches an output, and the equivalence proof stays undecided because a job can wait longer than any bounded depth |
| CI takes about 12 minutes, over its ten-minute aim | Both simulators run the whole top-level regression |
| Page release has unit tests only | The top-level release tests of the test plan are not in this tree yet; the release rate per page has not been measured |

## Documents

| Document | Contents |
| --- | --- |
| doc/interface.rst | Ports, host address space, mapping entry, hot layout and line encoding, DRAM layout, ordering outcomes, errors, reset, flush |
| doc/registers.rst | APB register map and commands |
| doc/allocator.rst | Allocator DRAM formats, charging and reservations |
| doc/architecture.rst | Microarchitecture |
| doc/page_lock_model.rst | Murphi models of the page lock protocol, their decisions and findings |
| doc/design_review.rst | Findings of the design reviews and the tests that cover them |
| doc/test_plan.rst | Top-level tests and cover points |
| doc/synthesis.rst | Synthesis flow, constraints and timing results |
| doc/ingress.rst, doc/xlat.rst, doc/hot_codec.rst, doc/migrate.rst, doc/memport.rst, doc/cold_codec.rst | Unit notes |
| tools/README.rst | Which tool runs each step |

## Build and test

The test command is `make -j 4 --output-sync=target ci`, which runs `lint`, `test`, `elab` and
`mutants`. CI calls it through `.ci/run` on a clean clone. It needs the simulator and synthesis
tool listed in tools/README.rst, Verilator 5.052, slang and Python 3 with the `lz4` package.

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on each shipped build (`rtl/imc.f`, `rtl/imc_cold.f`) |
| `make test` | Unit testbenches and top-level tests, in the simulator and in Verilator |
| `make elab` | Synthesis read of each build: no latch, loop, undriven or multiply driven net |
| `make mutants` | The one-line faults of `dv/mutants/mutants.tsv` against their unit tests |
| `make model` | The Murphi models (outside CI, needs the rumur package) |
| `make synth`, `make synth-unit UNIT=name` | Synthesis and timing at the ASAP7 slow corner (outside CI) |
| `make measure-latency`, `make measure-share` | The latency and fairness figures above |
