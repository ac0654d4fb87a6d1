Registers
=========

Software controls the block through an APB slave (``imc_regs``) with 32-bit registers and a
16-bit byte address. Outside reset every transfer completes with no wait state. PREADY is low
while the block is in reset, and an access whose setup phase falls in reset completes in the
first cycle after reset with PSLVERR and no effect, so software repeats it. An access to an
address that is not in the map below, or that is not a multiple of 4, completes with PSLVERR and
has no effect. Writes to read-only registers and reserved words are ignored without
an error, and reserved words and bits read as 0. The C header ``sw/include/imc_regs.h`` carries
the same offsets, bits and counter indices.

The block holds one register bank, so a write takes effect in the cycle after its access phase,
and a read returns the value at its setup phase.

Global registers
----------------

======= ============== ====== ============ ======================================================
Offset  Name           Access Reset        Fields
======= ============== ====== ============ ======================================================
0x000   ID             RO     0x494D4301   [31:0] block identifier
0x004   CTRL           WO     0            Write 1 to start: [0] INIT, [1] FLUSH, [2] RESTORE,
                                           [3] EPOCH, [4] RESUME, [5] RELEASE. Reads 0.
0x008   STATUS         RO     0x100        [0] INIT_BUSY, [1] FLUSH_BUSY, [2] RESTORE_BUSY,
                                           [3] READY, [4] JOBS_PAUSED, [5] META_ERR (sticky),
                                           [6] MIG_ERR (sticky), [7] RESTORE_ERR, [8] IDLE (no
                                           request, job or memory access in flight, where a
                                           request is in flight until the cycle after its last
                                           R beat or its B is first presented at its port,
                                           whether or not the host has taken it),
                                           [9] SCAN_BUSY, [10] RELEASE_BUSY, [11] RELEASE_DONE,
                                           [12] RELEASE_ERR, [13] ALLOC_FENCED
0x00C   IRQ_STATUS     W1C    0            [0] META_ERR, [1] MIG_ERR, [2] LOW_SPACE,
                                           [3] USAGE_WMARK, [4] FLUSH_DONE, [5] INIT_DONE,
                                           [6] RESTORE_DONE, [7] RELEASE_DONE, [8] ALLOC_FENCE
0x010   IRQ_ENABLE     RW     0            [8:0] enables, same bits as IRQ_STATUS
0x014   TENANT_EN      RW     0            [3:0] one enable per tenant
0x020   MAP_BASE       RW     0x00000      [22:0] page number of the mapping table
0x024   REC_BASE       RW     0x20000      [22:0] page number of the frame records
0x028   CTRL_BASE      RW     0x28000      [22:0] page number of the control block
0x02C   DATA_BASE      RW     0x28001      [22:0] first page of the data area
0x030   DATA_LIMIT     RW     0x800000     [23:0] end of the data area (exclusive). A value above
                                           0x800000 is stored as 0x800000.
0x034   BG_SHARE       RW     1024         [12:0] background beats per 4,096 cycles. A value
                                           below 16 is stored as 16.
0x038   EPOCH_CYCLES   RW     0            [31:0] cycles from one epoch start to the next. 0
                                           stops the timer.
0x03C   FREE_WMARK_LO  RW     0            [31:0] low-space watermark in bytes, low word
0x040   FREE_WMARK_HI  RW     0            [3:0] watermark bits 35:32
0x044   WMARK_STATUS   RO     0            [0] LOW_SPACE, [7:4] USAGE_OVER, one bit per tenant.
                                           The live watermark conditions.
0x048   EPOCH_COUNT    RO     0            [31:0] epochs whose scan started, wrapping
0x04C   EPOCH_SKIPPED  RO     0            [31:0] epochs skipped, wrapping
0x050   RELEASE_TENANT RW     0            [1:0] tenant of the next page release
0x054   RELEASE_FIRST  RW     0            [23:0] first host page number of the release range
0x058   RELEASE_LIMIT  RW     0            [23:0] end of the release range (exclusive)
0x05C   RELEASE_NEXT   RO     0            [23:0] page of the running release's current job;
                                           the pages below it are released
======= ============== ====== ============ ======================================================

Page numbers are DRAM byte addresses shifted right by 12. The offsets 0x018 and 0x01C and the
range 0x060 to 0x0FF are not mapped.

The interrupt output is ``|(IRQ_STATUS & IRQ_ENABLE)``, registered, so it follows a change of
either register by one cycle. It is a level. An event sets its IRQ_STATUS bit even while its
enable is clear. A write of 1 clears a bit, and an event in the same cycle as the clearing write
wins, so the bit stays set. META_ERR and MIG_ERR in STATUS are sticky and cleared only by reset.

ALLOC_FENCED in STATUS shows the allocator's fence (see the allocator specification, Fence). An
error response on any allocator write sets it, together with META_ERR. Only INIT and reset clear
it. An INIT clears it at its start, and it is set again at the end of that INIT only when the
write that closes the control block fails (see INIT). A RESTORE leaves it as it was. IRQ
ALLOC_FENCE is set in the cycle after ALLOC_FENCED goes from 0 to 1, and not again while it stays
set. While the fence holds, every allocation of a migration job is refused with an error, so
every rewrite, promotion and demotion that needs a chunk fails and counts in JOB_ERRORS, while
host requests that need no job are served as before.

The two watermark conditions come from the allocator and are shown live in WMARK_STATUS:

* LOW_SPACE holds while the bytes of whole free frames (on the shared 4 KB list or beyond the
  frontier) are below FREE_WMARK. A watermark of 0 never sets it.
* USAGE_OVER of tenant ``t`` holds while the tenant's USAGE is above its USAGE_WMARK. A watermark
  of 0 turns it off.

Their IRQ_STATUS bits are set when a condition starts, not while it holds. LOW_SPACE is set in
the cycle after the condition goes from false to true, and USAGE_WMARK whenever one tenant's
condition does, even if another tenant's already held. So software can clear the bit while the
condition still holds, and it stays clear until the condition ends and starts again or, for
USAGE_WMARK, until another tenant passes its watermark. The handler reads WMARK_STATUS to see
which conditions hold, frees space or moves a watermark, and writes 1 to clear the bit. A
condition that is already true when its watermark is written sets the bit within three cycles.

Tenant registers
----------------

The registers of tenant ``t`` (0 to 3) are at ``0x100 + 0x40 * t`` plus the offset below.

======= ================ ====== ======== ==========================================================
Offset  Name             Access Reset    Fields
======= ================ ====== ======== ==========================================================
+0x00   PART_BASE        RW     0        [23:0] first host page number of the partition
+0x04   PART_LIMIT       RW     0        [23:0] end of the partition (exclusive)
+0x08   WEIGHT           RW     1        [3:0] memory port weight (0 counts as 1)
+0x0C   WAY_MASK         RW     0        [7:0] translation cache ways the tenant may allocate
                                         into (0 means all ways)
+0x10   SHARED_TRK_CAP   RW     8        [5:0] shared trackers the tenant may hold. A value
                                         above 32 is stored as 32.
+0x14   QUOTA_LO         RW     0        [31:0] quota in bytes, low word. A quota of 0 means
                                         no limit.
+0x18   QUOTA_HI         RW     0        [3:0] quota bits 35:32
+0x1C   USAGE_LO         RO     0        [31:0] charge in bytes, 4 KB per frame the tenant holds
+0x20   USAGE_HI         RO     0        [3:0] charge bits 35:32, as latched by the last low-word read
+0x24   CHUNK_BYTES_LO   RO     0        [31:0] bytes of the chunks allocated to the tenant
+0x28   CHUNK_BYTES_HI   RO     0        [3:0] chunk bytes bits 35:32, as latched
+0x2C   USAGE_WMARK_LO   RW     0        [31:0] usage watermark in bytes, low word. 0 turns the
                                         tenant's USAGE_OVER condition off.
+0x30   USAGE_WMARK_HI   RW     0        [3:0] watermark bits 35:32
+0x34   DEMOTE_TOKENS    RW     16       [15:0] demotions the scanner may queue for the tenant
                                         in one epoch
+0x38   TOKENS_LEFT      RO     0        [15:0] tokens left in the current epoch
+0x3C   (reserved)       RO     0
======= ================ ====== ======== ==========================================================

USAGE and CHUNK_BYTES come from the allocator, which describes both figures. USAGE is the charge
that QUOTA and USAGE_WMARK are checked against. It counts 4 KB for every frame in which the
tenant holds a chunk or keeps a free chunk on its own lists, so it is never below CHUNK_BYTES.
Both are read like the counters. A read of USAGE_LO or CHUNK_BYTES_LO also latches the high bits
of the same figure, and a read of either high word returns the bits latched last. Software reads
the low word and then the high word, and gets a 36-bit value that the figure actually held.

Counters
--------

Each tenant has 22 counters of 64 bits. Counter ``k`` of tenant ``t`` has its low word at
``0x1000 + 0x200 * t + 8 * k`` and its high word 4 bytes above. Reading a low word also latches
that counter's high word, and the next read of any high word returns the latched value. So
software reads a counter as the low word followed by the high word, and gets a 64-bit value that
the counter actually held. A high word read without a low word read first returns whatever was
latched last. The counters are cleared by reset only, and writes to them are ignored.
Addresses in a tenant's counter range above the last counter (``+0xB0`` to ``+0x1FF``) and the
range from 0x1800 up are not mapped.

=== ====================== ===================================================================
k   Name                   Counts
=== ====================== ===================================================================
0   HOST_RD                Host read bursts
1   HOST_WR                Host write bursts
2   MEM_RD_BEATS           Memory port R beats charged to the tenant
3   MEM_WR_BEATS           Memory port W beats charged to the tenant
4   XLAT_HIT               Translation cache hits of host lookups
5   XLAT_MISS              Translation cache misses of host lookups, including a lookup that
                           waits on a fill already under way
6   HOT_LINE_RD            Lines of host reads from hot pages
7   COLD_LINE_RD           Lines of host reads from cold pages
8   ZERO_LINE_RD           Lines of host reads read as zero without a DRAM access
9   PROMOTIONS             Promotions of cold pages
10  PROMO_SKIPPED          Promotions skipped for quota
11  DEMOTIONS              Demotions
12  DEMO_ABANDONED         Demotions given up
13  RELAYOUTS              Overflow relayouts
14  ERR_PARTITION          SLVERR for an address outside the partition
15  ERR_DISABLED           SLVERR while the tenant is disabled
16  ERR_BURST              SLVERR for an unsupported burst
17  ERR_MEMORY             SLVERR of a host request for a memory port error response, and
                           every SLVERR of a job that JOB_ERRORS counts, whatever failed the
                           job. A host read answered SLVERR for a decode fault counts in no
                           error counter, and its lines count as for an OKAY read.
18  ERR_SPACE              SLVERR because no space was found
19  QUOTA_REFUSALS         Rewrites refused for quota
20  JOB_ERRORS             Migration jobs aborted by an error response, a decode fault or a
                           malformed cold block
21  RELEASED_PAGES         HOT and COLD pages turned ZERO by a page release
=== ====================== ===================================================================

The old lines that a write with partial strobes reads count in none of HOT_LINE_RD, COLD_LINE_RD
and ZERO_LINE_RD.

Every counter counts every event, and all 88 can step in the same cycle. ERR_MEMORY has two
sources, the hot unit for host requests and the migration engine for the parked requests of a
failed job. It counts one for every such SLVERR, also when both units report one for the same
tenant in the same cycle. The counter bank takes up to two events per counter and cycle, so later
counters with two sources are wired the same way.

Commands
--------

A write to CTRL starts at most one of INIT, RESTORE, FLUSH and RESUME. When several of their start
bits are set in one write, INIT wins over RESTORE, and RESTORE over FLUSH. A command written while
another one runs is ignored, and so is RESUME. The BUSY bit of a command is set from the cycle
after the CTRL write until the command completes.

INIT, RESTORE and FLUSH all begin by quiescing the block. They pause the migration jobs
(JOBS_PAUSED), then wait until the migration engine is idle (no job running in either buffer, no
free on its way to the allocator and no scanner lookup in flight) and the allocator is idle with
every one of its writes answered. The idle inputs are first sampled four cycles after the pause is
raised, so that a job start already on its way shows up as busy. Host requests are served during
the wait. Only then does the command itself start, so no job allocates into a table that INIT
has cleared, no free reads a record from before it, and a late error response fences the
allocator before the command rather than after it. The wait is as long as the running jobs take
(see the interface specification, Tenant isolation, for their bounds).

INIT
  Clears READY and RESTORE_ERR at once and quiesces. It then starts the initialization of the
  allocator, which clears ALLOC_FENCED and closes the control block first (see RESTORE), and
  starts that of the translation cache once the allocator has reported done. INIT completes when
  the translation cache reports done, and READY and IRQ INIT_DONE are then set. If the write that
  closes the control block fails, the allocator reports done with ALLOC_FENCED set. INIT then
  completes at once with IRQ INIT_DONE and READY clear, and the mapping table is not zeroed, so
  the flushed image stays whole. Software repeats INIT or resets the block. The
  pause of INIT is released as it completes, so JOBS_PAUSED then reads as it did before the INIT.

RESTORE
  Clears READY and RESTORE_ERR at once and quiesces. It then starts the allocator's restore from
  the control block. When the allocator reports done, IRQ RESTORE_DONE is set, and READY is set
  if the restore succeeded or RESTORE_ERR if it failed. While ALLOC_FENCED is set the allocator
  refuses the restore without reading DRAM, so it completes with RESTORE_ERR and leaves the fence
  set. Before the first change after a FLUSH, a successful RESTORE or reset (an allocation, a free,
  an INIT, or a job's commit that frees chunks without an allocation of its own), the allocator
  writes the magic word of the control block to 0, and while ALLOC_FENCED is set only an INIT makes
  that write. So after a FLUSH_DONE with ALLOC_FENCED clear, RESTORE succeeds if no such write has
  been made since and fails once one has been answered OKAY. A reset while one is in flight, or
  after one answered with an error, allows either (interface specification, Start-up and
  restore). A FLUSH that ends with ALLOC_FENCED set may still have written the magic word, and
  after a reset with no INIT in between its image is restored. In every other case RESTORE
  completes with RESTORE_ERR, after which software runs INIT. The control block is the one at CTRL_BASE when the last INIT, FLUSH or RESTORE started,
  or at reset, so moving CTRL_BASE after a FLUSH makes a later RESTORE read a different block.
  The pause is released as for INIT.

FLUSH
  Quiesces, then has the translation cache write back its dirty entries, and after that has the
  allocator write its state to the control block. IRQ FLUSH_DONE is set at the end. While
  ALLOC_FENCED is set, or if an allocator write fails during the flush, the control block is left
  without a valid magic word, so a later RESTORE of it fails with RESTORE_ERR. A FLUSH that ends
  with ALLOC_FENCED set leaves no image that may be restored until reset, and software runs INIT
  or resets after it.
  The jobs stay paused after the flush.

RESUME
  Releases the job pause. It has no effect while a FLUSH runs.

EPOCH
  Starts an epoch at once, as if the epoch timer had expired (see the interface specification,
  Access bits and epochs). It does not restart the timer. It takes no time of its own, so it can
  be written while another command runs, and it is then skipped and counted like any epoch that
  starts while the jobs are paused. The epoch starts in the cycle after the CTRL write, so a
  scan that is busy then skips it. An EPOCH in the same write as another command acts after it.
  With FLUSH the epoch is skipped, and with RESUME it starts a scan unless the jobs stay paused.

SCAN_BUSY is set from the start of an epoch until its scan has handed its last demotion to the
migration jobs. EPOCH_COUNT and EPOCH_SKIPPED step once per epoch, in the cycle after it starts
or is skipped, and wrap. TOKENS_LEFT is loaded from DEMOTE_TOKENS at each started epoch and falls
by one for each demotion the scanner queues. The scanner reads EPOCH_CYCLES, DEMOTE_TOKENS,
TENANT_EN and the partitions directly, and the interface specification (Access bits and epochs)
gives the rules of the timer and the scan.

RELEASE
  Starts a page release of the tenant in RELEASE_TENANT over the host pages from RELEASE_FIRST
  up to RELEASE_LIMIT (see the interface specification, Page release, for the checks, the jobs
  and the ordering). It is sequenced apart from the other commands. A RELEASE is taken while
  FLUSH runs or the jobs are paused, and its jobs then wait for RESUME. A RELEASE written while
  RELEASE_BUSY is set is ignored, and one written in the same CTRL write as INIT or RESTORE, or
  while INIT_BUSY or RESTORE_BUSY is set, is refused. INIT and RESTORE written while RELEASE_BUSY is set are ignored, because they would
  rebuild the mapping table and the allocator under the release.

RELEASE_BUSY is set from the cycle after a taken RELEASE until the job of its last page, or of the
page that failed, has released its hold. RELEASE_DONE is set as it clears, and IRQ
RELEASE_DONE a cycle later. A refused RELEASE sets RELEASE_DONE in the cycle after its CTRL
write, IRQ RELEASE_DONE a cycle after that, and never sets RELEASE_BUSY. RELEASE_ERR is set with
RELEASE_DONE when the release was refused or stopped on an error, and RELEASE_DONE and
RELEASE_ERR are both cleared when the next RELEASE is taken. RELEASE_NEXT is set to RELEASE_FIRST
by every RELEASE that is taken or refused, steps by one as each page's job releases its hold, and
stays at the failed page when a job fails.

TENANT_EN takes effect only while READY is set. So after reset, and from the start of an INIT or
RESTORE until it succeeds, every tenant port is disabled whatever TENANT_EN holds.

Reset
-----

Reset returns every register to the value in the tables, clears the counters, IRQ_STATUS and the
sticky bits, drops a running command and releases the job pause. A done report that arrives
after the reset for a command started before it is ignored.

Verification
------------

``tb_regs`` (``make test-regs``, seeds 1 to 3, in the simulator and in Verilator) reads every
register after reset, writes and reads back every writable field including the clamped ones,
checks that read-only and reserved words ignore writes and that unmapped and unaligned addresses
give PSLVERR, and checks that the configuration outputs follow the registers. It counts random
increments on both event inputs of all 88 counters, two events in one cycle on each counter, two
on ERR_MEMORY as its low word wraps, and reads one counter while it carries from the low into the
high word. It runs INIT and checks that the translation cache starts only in the cycle after the
allocator's done report, and that an allocator done report with ALLOC_FENCED set ends INIT with
IRQ INIT_DONE, READY clear and no translation cache start. It runs RESTORE with and
without an error, and FLUSH with the migration engine busy, and checks that commands written
while another runs are ignored. INIT and RESTORE are also held with the migration engine and then
the allocator busy, and it checks that neither starts its units until the jobs are paused and
both are idle, that the busy bits and JOBS_PAUSED show the wait, that a RELEASE is refused during
it, and that the pause is released afterwards unless a FLUSH had set it. It checks that
ALLOC_FENCED follows its input, that IRQ ALLOC_FENCE is set exactly one cycle after it rises and
not again while it stays set, and that IRQ_ENABLE is nine bits wide. It checks every interrupt source, W1C, the enables and the
sticky bits, and a reset in the middle of INIT with an access in the first cycle after it. It
writes and reads back FREE_WMARK and every USAGE_WMARK, checks that their outputs follow, that a
carry between the low-word and high-word reads of USAGE and CHUNK_BYTES is not seen, that
WMARK_STATUS follows the conditions, and that LOW_SPACE and USAGE_WMARK are set as a condition
starts, stay clear after W1C while it holds, and are set again by a new start or by a second
tenant.
For the page release it writes and reads back RELEASE_TENANT, RELEASE_FIRST and RELEASE_LIMIT
and checks their outputs, that RELEASE_NEXT shows its input and ignores writes, that CTRL.RELEASE
gives one command pulse and is refused in the same write as INIT or RESTORE, that INIT and
RESTORE are ignored while RELEASE_BUSY is set, and that the three status bits and IRQ
RELEASE_DONE follow their inputs. The walk and its checks are tested in ``tb_migrate``.
``check_header.py`` (run by ``make test-regs``) compares every offset, bit, reset value and
counter index in the C header with the RTL register package and ``counter_e``, and checks that
the interrupt bits fill IRQ_ENABLE exactly and that no two STATUS bits overlap.

For the epochs ``tb_regs`` writes and reads back EPOCH_CYCLES and DEMOTE_TOKENS and checks their
outputs. It checks that CTRL.EPOCH gives one command pulse alone, with INIT and while INIT runs,
that INIT and RESTORE mark the access bits unknown, that SCAN_BUSY and TOKENS_LEFT show their
inputs, and that EPOCH_COUNT and EPOCH_SKIPPED count 300 cycles of random and back-to-back pulses.
