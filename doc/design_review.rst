Design review
=============

The plan was reviewed before any design work by reviewers who had no part in it, working from the
requirements and the plan alone. They worked concrete cases through it, recomputed its budgets, and
reported only faults they could show with a failing case. Severity H means corruption, a hang or a
missed requirement, M a wrong outcome in a reachable case, and L a contradiction between documents. A second review of the plan added
findings 13 to 16, and a review of the landed RTL, tests and known issues added findings 17
to 23. The redesign of the epoch scanner and the demotion's stop window was reviewed before its
RTL was written (findings 24 to 30), and so were the background turn at the memory port and the
allocator fence (findings 31 to 38), the allocator's closing write of the saved image
(findings 39 to 46) and the per-tenant hot paths at the memory port (findings 47 to 54). The rule
that lets a busy tenant keep its turn was reviewed after its RTL was written (findings 55 to 60).
The hot unit's request slots and write sequencer, changed so that the weights give their shares
with writes and short reads, were reviewed before their RTL was written (findings 61 to 70).
The memory port's rule that keeps a write in flight until its B was reviewed after its RTL was
written (findings 71 to 74), and the close of the control block before a job's commit before its
RTL (findings 75 to 80). The hot unit's 64 request slots and the give-back of a held tenant's write
lines were reviewed before their RTL (findings 81 to 91), and so were the offers made only to
tenants with room at the translation cache and the ingress, with the rules that the give-back
gained while it was written reviewed after their RTL (findings 92 to 98).
Each row names the test or run that would fail without its fix. A row whose
test does not exist yet says so.

.. list-table::
   :header-rows: 1
   :widths: 4 30 4 32 30

   * - #
     - Failing case
     - Sev
     - Fix
     - Test or run
   * - 1
     - A write whose W data never comes stays ACTIVE, so a relayout's hold on its page is never
       granted and its migration buffer never frees. Two such pages block every cold access.
     - H
     - A write becomes ACTIVE only once its last W beat is in the write buffer.
     - ``withheld_wdata`` (top level). The page-lock proof (``make formal``, doc/formal.rst)
       shows that a hold is granted only once no request on its page is ACTIVE.
   * - 2
     - A promotion keeps running after its read is answered. A flush then writes back entries and
       list heads before the job commits and frees its old chunks, so DRAM names chunks that are
       also on the free lists.
     - H
     - Flush pauses job starts and the epoch timer, waits for both buffers and every allocator
       write, writes back the entries, then the allocator state last.
     - ``flush_during_relayout`` and ``flush_cold`` (top level), ``tb_migrate`` flush during a
       promotion and during a demotion (unit)
   * - 3
     - The DRAM reorders a job's late writes after its commit, or a late free-list header write
       after the chunk was handed out again, and stale bytes overwrite live data.
     - H
     - A job commits only after all its writes have B, and the allocator hands out a chunk only
       after its own header writes into it have B.
     - ``slow_writes_reuse`` (top level), ``tb_alloc`` with delayed writes (unit), the chunk
       ownership proof and ``a_handout_clear`` (``make formal``, doc/formal.rst)
   * - 4
     - A demotion reads a line that returns SLVERR, compresses the bad data and commits.
     - H
     - An error response on any job access aborts the job before its commit, frees what it took,
       answers its requests with SLVERR and sets a sticky bit, a counter and the interrupt.
     - ``job_error`` (top level) covers errors on relayout reads and writes. ``tb_migrate``
       errors on every phase of a rewrite, a promotion and a demotion (unit). The top-level
       ``cold_job_error`` fails as a listed known issue (an allocator read error is counted as no
       space)
   * - 5
     - The background limiter counted at issue, so late returns bunched into one window, and job
       metadata was not counted at all.
     - H
     - Every job and allocator access is background; beats are counted at R and W, and a request
       is admitted only if transferred, outstanding and own beats stay within the share.
     - ``bg_window`` (top level), ``tb_memport`` (unit). The top-level ``bg_window_cold`` fails as
       a listed known issue (its promotions did not all finish in time)
   * - 6
     - With pipelined acceptance, a same-ID request and a conflicting request accepted on
       consecutive cycles missed each other in the searches.
     - H
     - The conflict and same-ID searches include requests still in the acceptance pipeline.
     - ``back_to_back`` (top level), the pipeline model (``make model``), the responses proof
       with its deliberate test bug F1 (``make formal``, doc/formal.rst)
   * - 7
     - A relayout queued behind a demotion of the same page treated the new COLD entry as HOT.
     - H
     - A rewrite job acts on the type it reads under its hold, and a demotion gives up if a
       request on its page is parked or waiting.
     - ``tb_migrate`` relayout behind a demotion, and a waiting request at three phases of a
       demotion (unit). The top-level ``demote_write_phase`` and ``relayout_behind_demotion``
       fail as listed known issues (a write accepted early in a demotion did not stop it)
   * - 8
     - The quota check counted old bytes of jobs in flight, refusing a write that fits, and two
       rewrites could pass together and overrun the quota.
     - M
     - Check the committed charge plus reserved growth, reserved atomically per job. With quotas
       charged by whole frames (row 13), a job states the bytes it allocates and the allocator
       reserves the frames they may carve.
     - ``tb_alloc`` reservation cases (unit), ``quota_refusal`` and ``quota_race`` (top level)
   * - 9
     - Translation misses were served first come first served, so a missing tenant took more than
       its share and the deficit round robin never acted.
     - H
     - Three miss registers per tenant and four for jobs, fills round robin, two metadata slots
       per tenant, and every request of every class waits for its tenant's turn.
     - ``make measure-share`` and ``fair_miss`` (top level), ``a_grant_bound`` in the top-level
       tests. The grant bound proof by induction with its deliberate test bug F4 (``make
       formal``, doc/formal.rst).
   * - 10
     - One compressor lane per page could not reach 4 B per cycle on one-port macros.
     - H
     - Four lanes, one per 1 KB block, each with its own 1R1W hash table.
     - ``make cold-size`` and the rate figures of ``make test-cold``
   * - 11
     - The decompressor read stale history for short offsets and fell short of 16 B per cycle.
     - H
     - Four lanes with history in register files and a forwarding window in flops.
     - ``tb_cold`` offsets 1 to 64 and minimum-length runs (unit)
   * - 12
     - Marking access bits needed a read and a write per mark, halving the ingress rate, and a mark
       between the scanner's read and clear was lost.
     - M
     - 1R1W register files with bit write masks, one masked write per mark. The scanner's read
       clears its word through a stale flag instead of a write, and a mark that meets the read
       writes the whole word with only its own bit set.
     - ``tb_scan`` tests ``marks_every_cycle`` and ``mark_offsets`` (unit), ``marks_during_scan``
       (top level)
   * - 13
     - One tenant's half-empty frames cannot coalesce after it frees chunks, and its quota only
       counts chunk bytes, so it can occupy far more frames than its quota. Other tenants then
       get SLVERR below their own quotas.
     - H
     - Each carved frame belongs to one tenant, free lists below 4 KB are per tenant, and the
       quota is charged for the whole frames a tenant holds.
     - ``tb_alloc`` tests ``test_fragmentation``, ``test_frame_quota`` and ``test_quota_jobs``
       (unit), ``quota_refusal`` and ``space_exhausted`` (top level)
   * - 14
     - With a background share below one job's burst (for example 40 beats against a 64-beat
       chunk write), the limiter never admits the burst, the job keeps its hold and every request
       on the page hangs. A share of 0 stops every job for good.
     - H
     - Background bursts are at most 16 beats, the job engine splits longer transfers, and the
       share register never holds less than 16 beats.
     - ``min_bg_share`` and ``bg_window`` (top level), ``tb_memport`` at a share of 16 and the
       ``tb_regs`` clamp (unit)
   * - 15
     - After a flush and a reset nothing loads the allocator state back, so a restarted block
       hands out frames that hold live pages, and per-tenant usage restarts at zero.
     - H
     - Flush also saves per-tenant usage. RESTORE loads the whole allocator state, and tenant
       enables take effect only after INIT or RESTORE has completed.
     - ``tb_alloc`` flush and restore (unit), ``tb_regs`` READY gating (unit), ``flush_restore``
       (top level)
   * - 16
     - A tenant at its quota cannot release space when asked to balloon: zero writes to a cold
       page need a rewrite that the quota refuses, and on a hot page they only set zero bits.
     - M
     - An APB command releases a page range: a job under the hold commits the all-zero entry and
       frees the chunks, without a quota check. Release jobs run one at a time, so a release
       never takes both buffers from promotions.
     - ``tb_migrate`` release tests (unit): a range of HOT, COLD, ZERO and unwritten pages at the
       quota with no reservation or allocation, refusals, errors, parks and a pause. The top-level
       tests ``release_quota``, ``release_queued``, ``release_migrating``, ``release_zero_range``,
       ``release_flush_reset``, ``release_refused`` and ``release_buffers``. The
       page-lock proof covers the release jobs' holds (``make formal``, doc/formal.rst).
   * - 17
     - The hot unit answers a host read SLVERR for a memory error while a failed job answers a
       parked write of the same tenant SLVERR in the same cycle. ERR_MEMORY took the OR of the
       two pulses and counted one.
     - M
     - The counter bank takes two events per counter and cycle, and ERR_MEMORY gets the job's
       pulse on its second input.
     - ``test_counter_two_events`` in ``tb_regs`` (unit). The top-level test with errors on two
       paths at once: ``err_memory_two_paths``, which failed before the fix.
   * - 18
     - An allocation popped its chunk and pushed the split halves before it read the frame
       record. An error on that read, or a B error of any earlier write arriving meanwhile,
       answered ``ok = 0`` with the chunk on no list and with no owner until the next INIT, and
       the free bytes still counted it.
     - M
     - An allocation does its reads before it changes anything, so a read error leaves every list
       as it was. A B error no longer changes the outcome of any operation. A free whose record
       or buddy read fails pushes the chunk at the size it has reached.
     - ``test_error_injection`` in ``tb_alloc`` (unit). The top-level test of free bytes and usage
       after a failed job: ``alloc_error_exact``, which failed before the fix.
   * - 19
     - A read on a page under demotion waits in its port queue for read buffer lines. The hold
       sees no waiting request, the demotion commits, and the read then parks and promotes the
       page it has just made cold, although it was accepted before the commit.
     - M
     - ``o_hold_waiting`` also covers served requests in the port queues, which hold every
       request from the cycle after its handshake until it takes a tracker.
     - ``tb_ingress`` test ``queued_waiting`` (unit), which failed before the fix
   * - 20
     - A compressor lane took its next block only after its done pulse, so the drain of the last
       sequence through the encoder (up to 4 cycles on generated pages, up to 50 on blocks that
       turn raw in their last sequence) added to every page, and the rate missed 1,024 cycles per
       page.
     - H
     - A lane holds two blocks. The search takes the next block in the cycle of its last feed
       step while the encoder and the output finish the last one, the line copy has one half per
       block, and the lines of the next block past its first wait for the done pulse.
     - The back-to-back run of ``tb_cold`` and its rate check in ``make test-cold`` (unit)
   * - 21
     - A job lookup's fill, which is background, waits at the limiter (BG_SHARE 16, both job
       buffers busy) in the translation cache's one read register, and every tenant's fill
       queues behind it, so one tenant's churn stalls the others' misses for thousands of cycles.
     - H
     - Every traffic class has its own path into the memory port: one fill path per tenant and
       one for the jobs' fills. Within a tenant the port ranks foreground before background. The
       specification states the grant bound and the fill bound.
     - ``test_job_fill_held`` in ``tb_xlat`` (unit, fails on the old RTL with 0 of 6 misses
       done). The top-level test of the fill bound is not in this branch.
   * - 22
     - The limiter let reads admit only on even cycles and writes on odd ones, and nothing in the
       cycle after an admission, so mixed background reads and writes were admitted at most every
       other cycle and one-beat bursts ran at half rate.
     - M
     - The room offered in a cycle deducts the previous cycle's admissions, both from flops, and
       one channel sees the room less one longest burst, alternating, so a read and a write can
       be admitted in every cycle.
     - ``bg_rate`` phase of ``tb_memport`` (unit, 2.00 admissions per cycle, 0.50 on the old RTL)
   * - 23
     - Tenant 0 writes zero lines and exception claims on pages beyond the cache while its three
       miss registers are busy. imc_xlat refuses its field update, the hot unit holds the update
       port and the head of its one commit queue, and every other tenant's writes stop behind
       them until tenant 0's fills return.
     - H
     - A commit queue per tenant over a shared line store, with the tenants' updates taking turns
       and a refused update withdrawn. Request slots, write pool entries and commit credits keep
       one or two per tenant, a stalled request steps aside in the write sequencer, and imc_xlat
       answers each tenant from its own queue. The specification states the write bound.
     - ``blocked_update_test`` in ``tb_hot`` (unit, fails on the old RTL, which never finishes
       the other tenants' writes and stops at the watchdog). The top-level test of the write
       bound is not in this branch.
   * - 24
     - A scan queues demotions faster than they run. With four demotions queued, FLUSH pauses the
       jobs, and the lookup slots hold HOT answers that cannot retire. The scanner never reports
       idle, so FLUSH_DONE never comes.
     - H
     - A slot holding its answer counts as idle. It retires once the jobs resume, which is safe
       because a demotion reads the entry again under its hold.
     - ``test_flush_full`` in ``tb_scan`` (unit), ``scan_flush_resume`` (top level)
   * - 25
     - A job sets a region's hot bit in the cycle in which the region's last page retires. The
       retire decides the clear without it, the clear is written after the set, and the HOT page
       is never a demotion candidate again.
     - H
     - A set is forwarded into that cycle's retire decision, and any set that arrives before the
       clear is written to the RAM cancels the clear.
     - ``test_hot_set_timing`` and ``test_sets`` in ``tb_scan`` (unit),
       ``scan_hot_during_scan`` (top level)
   * - 26
     - A write with its handshake one cycle after the stop window closes finds the page COLD and
       parks. If the promotion is skipped for quota, it completes SLVERR, where one cycle earlier
       it would have stopped the demotion and completed OKAY.
     - M
     - The outcome table of the specification (Demotion) states the promotion's outcomes for a
       request after the window.
     - ``demote_window_close`` (top level) checks both sides of the closing edge
   * - 27
     - The scan-time example printed lookup figures for 2,000 candidate regions that all hold HOT
       pages, while the demotions of those pages bound the scan far above them.
     - M
     - The example states the demotions queued and the cycles per demotion, and gives one case
       limited by tokens and one by lookups.
     - ``make measure-scan``
   * - 28
     - A tenant that keeps its own foreground reads at the memory port holds its scanner fill in
       the translation cache's one job-class read register, and another tenant's promotion fill
       waits behind it.
     - M
     - Scanner fills are background traffic of their tenant, served within the background turn's
       bound, and a buffer's fill enters the read register ahead of any scanner fill not yet
       taken.
     - ``tb_xlat`` buffer-first fill test (unit), the ``turn`` phase of ``tb_memport`` (unit)
   * - 29
     - A region crossed by a partition edge never loses its hot bit, and a region split between
       two tenants was described two ways.
     - M
     - Each tenant's pass looks up only its own pages, and a region crossed by a partition
       boundary keeps its bit, as the specification states.
     - ``test_word_cross`` in ``tb_scan`` (unit)
   * - 30
     - Pages whose demotion gives up for size take every token in every epoch, so the demotable
       pages above them are never reached.
     - M
     - A resume point per tenant: the next scan starts after the last page that took a token.
     - ``test_resume`` in ``tb_scan`` (unit), ``scan_resume_point`` (top level)
   * - 31
     - A tenant's own stream of one-beat scanner lookups takes every drop of the background room
       and ends the tenant's claim with each grant, so its 16-beat job burst never fits and the
       job never ends.
     - H
     - Claims and waiting flags are per background path, a claim ends only when its own path is
       granted, and no other background path is admitted while it is held.
     - The ``stream`` phase of ``tb_memport`` (unit; a copy without claims let 1 burst in and
       failed)
   * - 32
     - After a fence, a RESTORE of an earlier flush put chunks that pages now own back on the free
       lists, so a chunk could get two owners.
     - H
     - RESTORE is refused while the allocator is fenced. Only INIT or reset clears the fence.
     - ``test_fence`` in ``tb_alloc`` (unit), ``alloc_write_error`` (top level)
   * - 33
     - INIT, the way out of the fence, ran while a job was mid-allocation and while frees and
       allocator writes were still outstanding, so a job committed into the new table and a late
       free read records from before INIT.
     - H
     - INIT and RESTORE first pause the jobs and wait, as FLUSH does, until the migration engine
       and the allocator are idle and every allocator write has its B.
     - ``test_fence_and_quiesce`` in ``tb_regs`` (unit), ``alloc_write_error`` (top level)
   * - 34
     - The bound on a parked request assumed one job per requester path, but both buffers share
       the migration read and write paths and the scanner shares the job fill path, which can
       double each access's wait.
     - H
     - Each access on a shared path counts twice the per-access bound, and the tables are
       recomputed.
     - None. The bounds in doc/interface.rst (Tenant isolation) are derived, not measured
   * - 35
     - An allocator operation was counted as 18 DRAM accesses, but a 64 B free that merges up to
       4 KB takes 22.
     - M
     - The count and the job-duration tables use 22.
     - None beyond the derivation. ``test_error_injection`` in ``tb_alloc`` injects on every one
       of those accesses
   * - 36
     - The claim's length assumed slots drain within the read latency R, but write slots free
       only at B.
     - M
     - The claim's length uses max(R, W).
     - None. The grant proof's background bound (``make formal``) covers the turn, not the
       claims
   * - 37
     - After fenced frees, whole free frames can stay below FREE_WMARK, so LOW_SPACE stays set
       although the specification promised it would return.
     - M
     - The specification (Errors, space and quota) lists LOW_SPACE among the figures a fence can
       leave changed.
     - None
   * - 38
     - FLUSH sent all beats of the control block before any B. An error on a later beat left an
       image with a valid magic word, which a RESTORE would take.
     - M
     - FLUSH writes beat 0 with magic 0 first, then the other beats, and the magic word last only
       if nothing erred.
     - ``test_fence`` in ``tb_alloc`` (unit)
   * - 39
     - The flush's magic write is answered SLVERR but lands. The image flag stays clear, so the next
       INIT writes no closing word, and after new carves, a reset and a RESTORE the old lists hand
       out frames that live pages hold.
     - H
     - The flag is set when the flush issues its magic write, whatever the answer.
     - ``test_magic_error`` in ``tb_alloc`` (unit)
   * - 40
     - The closing write of an allocation or free is answered SLVERR and dropped, but the
       operation goes on as one begun before the fence: a carve writes its record and answers
       ok, or a free writes a header into a chunk a restored page still holds.
     - H
     - The operation decodes its own closing write's answer and on an error runs as one taken
       while fenced: allocations (carves too) are refused with an error flag, and frees stay on
       chip with no header or record write.
     - ``test_close_error`` in ``tb_alloc`` (unit), carve and free, the write landed and lost
   * - 41
     - INIT's closing write fails, yet the mapping table is zeroed and READY is set, so after a
       reset RESTORE brings back an image whose pages all read zero while its chunks stay charged.
     - M
     - The allocator reports INIT done with the fence set, and INIT then ends with INIT_DONE, READY
       clear and the table untouched.
     - ``test_init_close`` in ``tb_alloc`` and ``test_init_order`` in ``tb_regs`` (unit)
   * - 42
     - A page release, an all-zero demotion or a promotion to ZERO commits, its entry is written
       back, and a reset comes before the job's first free. RESTORE then succeeds, and the page's
       old chunks stay charged and on no list until INIT.
     - M
     - A job whose commit frees old chunks without an allocation of its own has the control
       block closed before it commits (findings 75 to 80).
     - ``release_close_reset`` and ``zero_demote_close_reset`` (top level), the close tests in
       ``tb_migrate`` (unit)
   * - 43
     - The closing write carried tenant 0, so a tenant's job waited on tenant 0's grant bound,
       which that job's bound does not count.
     - M
     - The closing write carries the tenant of the operation that triggers it, and 0 for INIT.
     - ``test_close_order`` in ``tb_alloc`` (unit)
   * - 44
     - The job-duration table still counted 22 accesses per allocator operation, while the first
       operation after a flush, restore or reset makes one more.
     - M
     - Each job bound gains one P (interface specification, Tenant isolation).
     - None (computed)
   * - 45
     - Software moves CTRL_BASE between a FLUSH and the first change. The closing write lands in
       the new block, and after a reset RESTORE reads the old one, whose magic word is still valid.
     - M
     - The control block's base is taken at reset and when INIT, FLUSH or RESTORE starts, and the
       closing write goes there.
     - ``test_ctrl_base_moved`` in ``tb_alloc`` (unit)
   * - 46
     - The fence text, the INIT paragraph of the register map, the test paragraph of ``tb_regs``,
       the count of a 64 B free's accesses and the RESTORE rule contradicted the closing write.
     - L
     - The documents were brought into line.
     - None (documents)
   * - 47
     - A tenant at weight 1 makes a 16-line write with a clear strobe byte on every line. The one
       write sequencer waits for each of its old-line reads, each behind that tenant's grant, and a
       full-line write of another tenant waits behind it far beyond B\ :sub:`t`.
     - H
     - The sequencer steps aside at once when the old-line register of its request's tenant is
       busy and resumes at that line later. B\ :sub:`t` counts the stall cycles that remain.
     - ``step_aside`` in ``tb_hot`` (unit) exercises the rule. It also passed on the hot unit from
       before the change, whose single path gave no tenant its own grant, so no test fails
       without the fix.
   * - 48
     - With one write-burst entry per tenant, each freed only by its last W beat, a tenant's write
       path drops valid after every grant, the turn moves on, and writes get equal shares.
     - M
     - Two write-burst entries per tenant and four shared, and B\ :sub:`t` counts the W drain.
     - ``weighted_mixed`` (top level)
   * - 49
     - A tenant going from busy to idle frees as little as one beat but raises the beat
       reservation by 16, so an idle tenant can find no room and lose its turn.
     - M
     - Fixed reservations: each tenant's first 16 beats and first burst record come from its own
       reserve, the rest is shared.
     - ``reserve`` in ``tb_hot`` (unit)
   * - 50
     - With one request register per path, the turn tenant's read path is empty in the cycle after
       its grant while another generator takes the issue cycle, so the turn moves on.
     - M
     - A two-deep request stage per read path. The idle read still reaches the port as early as
       before.
     - ``weights_hot`` in ``tb_hot`` (unit), ``weighted_reads`` (top level)
   * - 51
     - Zero lines reach the decoder only in cycles without a hot beat, so another tenant's stream
       of beats holds a zero-line read back for as long as it lasts.
     - M
     - The zero queue takes the decoder after 16 waiting cycles or when it is full.
     - ``zero_starve`` in ``tb_hot`` (unit)
   * - 52
     - The claim that eleven read requesters need no deeper logic than eight rested on no run.
     - L
     - The memory port and the hot unit were synthesized after the change.
     - ``make synth-unit UNIT=memport``, ``make synth-unit UNIT=hot``
   * - 53
     - Single-line reads cannot keep the port busy (16 request slots of about R + 8 cycles each),
       so the stated shares need multi-line bursts.
     - L
     - The memory port document states the condition.
     - None (documents)
   * - 54
     - The storage table, the requester counts, the timing section and the write data streams of
       the documents contradicted the per-tenant paths.
     - L
     - The documents were brought into line.
     - None (documents)
   * - 55
     - Every tenant is limited by its own reads in flight (four 16-beat reads, the DRAM's read data
       the bottleneck). The turn tenant waits with nothing ready, a tenant at the debt limit becomes
       ready and moves the turn, and every tenant keeps four bursts in flight, so weights 1, 2, 3
       and 4 give 25 % each.
     - H
     - None in the design. The specification states that weights give their shares while the
       tenants keep requests waiting at the port, and that tenants limited by their own requests
       in flight share by what they keep in flight. Listed among the known issues.
     - Phase ``flight`` in ``tb_memport`` (unit) measures the case
   * - 56
     - A tenant leaves its turn with 960 beats of credit, its weight is then written from 15 to 1,
       and it takes idle channels ahead of every borrower for up to 960 beats, beyond N\ :sub:`t`.
     - M
     - Every deficit is capped at its current quantum in every cycle.
     - Phase ``clamp`` and assertion ``a_deficit_within_quantum`` in ``tb_memport`` (unit)
   * - 57
     - The two-level choice was described as ordering borrowers from the turn, while rule 2 orders
       them from the borrow pointer.
     - L
     - The RTL already ordered them from the pointer. The document was corrected.
     - ``a_two_level_equal`` in ``tb_memport`` (unit)
   * - 58
     - With one borrow pointer, a read and a write granted to two borrowers in one cycle left the
       pointer's next value unstated, and one reading of it starves a borrower.
     - L
     - Each channel has its own borrow pointer.
     - None beyond ``a_two_level_equal``
   * - 59
     - The reset values of the turn, the borrow pointers, the streak, ``bg_first`` and the served
       set were not stated.
     - L
     - The memory port document gives them.
     - The reset phase of ``tb_memport`` (unit)
   * - 60
     - The memory port's result tables predated the turn rule.
     - L
     - The figures were measured again.
     - ``make test-memport``
   * - 61
     - With writes at weights 1 to 4 and AWREADY in 12 % of cycles, the weight-4 tenant is backed
       up with two closed bursts. Once one is granted, its request reloads two cycles later at the
       earliest and its next burst closes about 12 cycles after that, while the other burst is
       granted within 13 cycles in four cases of five. Its path runs empty and borrowers take the
       handshake.
     - M
     - A tenant's backlog counts its lines from their issue, and the limit of 18 leaves the lines
       of a third burst on their way. A request that stepped aside because its tenant backed up
       resumes ahead of new requests, and the emptiest tenant goes first.
     - ``weights_mixed`` in ``tb_hot`` (unit), ``weighted_mixed`` (top level)
   * - 62
     - The backed-up flag rose when a second burst closed, about eight cycles after its last line
       was issued, and the lines on their way still opened bursts. Two tenants writing lines that
       alternate with zero lines (one-beat bursts) held all eight shared write burst entries, and
       the weight-4 tenant kept only its own two.
     - M
     - The backlog counts lines from their issue, and a tenant takes at most three shared write
       burst entries.
     - ``backlog`` in ``tb_hot`` (unit), assertion ``a_shared_cap``. The zero-line case has no
       test of its own.
   * - 63
     - Eight slots per tenant and none shared hold the weight-4 tenant of one-line reads to
       8 / (R + 8) reads per cycle (32.5 % at ARREADY 60 %), and a lone reader to eight reads.
     - M
     - Four slots per tenant and 16 shared, lent only to a tenant with no read waiting for its
       address generator and, while it is backed up, no write waiting for the sequencer. The
       specification states the rate up to which the slots keep the weights.
     - ``slots`` and ``weights_lines`` in ``tb_hot`` (unit), ``weighted_lines`` (top level). The
       ARREADY 60 % case was not run.
   * - 64
     - B\ :sub:`t` rested on at most one request of each other tenant being loaded ahead of *t*,
       which the new step-aside rule breaks.
     - H
     - B\ :sub:`t` was derived again by counting every line of the other tenants once (constant
       9,536, so 56,171 + R + W at weights 1).
     - None (derivation in the interface specification). No test measures B\ :sub:`t`.
   * - 65
     - A tenant whose field updates are refused had its requests loaded in turn, each stalling
       16 cycles, while its lines held the shared commit credits and pool entries, so a weight-4
       writer moved about 0.07 beats per cycle.
     - M
     - Such a tenant is backed up, so its requests are not loaded and it takes no shared pool entry
       or commit credit. The lines it picked before its head started to wait keep the credits
       they took, so another writer still runs on its own credit, one line per seven cycles.
       Listed among the known issues.
     - ``held_updates`` in ``tb_hot`` (unit), failing and listed
   * - 66
     - The weight-4 tenant of ``weighted_reads`` is limited by its four 16-line reads in flight
       (its 64-line read buffer) and stays below 40 %.
     - L
     - None. The tenant's own read buffer limits it, and the shares stay within the band.
     - ``weighted_reads`` (top level) on seeds 1 to 10: 37.28 to 39.78 %
   * - 67
     - A lone one-line reader had eight reads in flight instead of ten.
     - L
     - The shared slots let a lone reader hold 20.
     - ``slots`` in ``tb_hot`` (unit)
   * - 68
     - With 16 B or 32 B slots the sequencer's one line per cycle can be slower than the write
       channel, and its order, not the weights, then sets the shares.
     - L
     - The interface specification and the hot codec document state it.
     - None (documents)
   * - 69
     - A request that steps aside for any waiting request would step aside for one of a backed-up
       tenant and leave the sequencer idle.
     - L
     - A request steps aside only while a request that can be loaded waits.
     - ``backlog`` in ``tb_hot`` (unit), assertion ``a_load_clear``
   * - 70
     - A rewrite job that needed a slot of its tenant could deadlock with a parked write and
       queued reads that fill the tenant's own slots.
     - L
     - A rewrite job takes no slot of the hot unit, and the hot codec document says so.
     - None (documents)
   * - 71
     - This review of the change that keeps a write in flight until its B ran after the change's
       RTL was written. The grant proof had been run while a write left the flight count at its
       last W beat. The count is now released by the B, which the DRAM can hold back for ever,
       and a harness that tied the B to the W channel or bounded its delay would prove nothing
       about a stalled B.
     - M
     - None in the RTL. The harness drives the end of every burst from a free input with no
       assumption, so a B can come in any cycle or never, and the lemma on cycles without a grant
       holds whatever keeps the turn tenant busy. The proof and its cover run were run again, and
       the formal document says so. No separate lemma for a tenant waiting for its B was added.
     - ``grant`` and ``grant-cover`` (``python3 formal/run.py --only grant grant-cover``): proved
       by k-induction at depth 6, every cover reached, F4 and F6 caught
   * - 72
     - The block is reset while four writes of tenant 0 wait for their B and the DRAM controller
       is not. The late B takes the tenant's flight count from 0 to all ones, so the tenant stays
       busy until the next reset. The count must also now reach all 96 read and write slots.
     - L
     - None in the logic. The DRAM controller must be reset with the block (interface
       specification, Reset), so no B crosses a reset, and the memory port document says so where
       the rule is described. The count is 7 bits wide, and ``a_flight_within_slots`` checks that
       it never exceeds 96.
     - ``a_flight_within_slots`` and ``a_flight_counted`` in every phase of ``tb_memport``
       (``make test-memport``). No test resets the block without its DRAM controller, which the
       specification rules out.
   * - 73
     - At weights 1/1/1/1 tenant 0 holds the turn with four writes whose B is held for 5,000
       cycles and nothing pending, while tenant 1 sends a 16-line read every 100 cycles. Tenant 1
       borrows every read and reaches -512 after 32 reads before the turn moves, and later gets
       about 512 beats fewer than the others when the port is the bottleneck.
     - L
     - None. The debt is bounded by D - 1 + 4L = 575 beats, and reads in flight already allowed it.
       The interface specification (Shares) and the memory port document state it, with this
       example.
     - None (documents). No phase holds a B back that long.
   * - 74
     - The weighted shares with writes rested on one run at a DRAM latency of 24 to 40 cycles. A
       tenant whose gap from its last grant to its next request outlasts the borrowers' room
       loses the turn as before, and at 15/1/1/1 the weight-15 tenant, with at most 128 beats in
       flight against a quantum of 960, is limited by its own requests in flight.
     - L
     - The testbench gained writes-only, long write latency and 15/1/1/1 mixed phases. The memory
       port document gives the reason for counting a write to its B, states in the grant bound
       that a tenant waiting for its B keeps the turn only until a ready tenant cannot borrow, and
       gives the shares of the new phases.
     - ``wflight``, ``wlong`` and ``mixed15`` in ``tb_memport`` (``make test-memport``).
       ``wflight`` fails on a copy of the RTL that counts a write only to its last W beat.
   * - 75
     - The outcomes of RESTORE were stated by the allocations and frees since the flush. A
       release whose closing write is answered OKAY and whose commit then fails leaves RESTORE
       refused with neither, a closing write answered SLVERR can leave either outcome, and an
       allocation refused under the fence of a failed magic write makes no closing write, so
       RESTORE can still succeed.
     - L
     - The interface specification (Start-up and restore) states the outcomes by the closing
       write and lists what makes one, and the register map's RESTORE follows.
     - ``test_close_request`` in ``tb_alloc`` (unit): a restore after a close answered OKAY is
       refused, one after a lost error B restores, and one after a landed error B is refused
   * - 76
     - A top-level run of the reported case whose DRAM model applies the held closing write
       passes on the old design, because RESTORE then fails, which the test accepts.
     - M
     - The DRAM model of the top-level test holds back a control-block write with its B and
       drops it at reset, so after the mend RESTORE succeeds. Unit cases cover a promotion to
       ZERO, a second close request during the closing write, a close while fenced with the flag
       clear, and that a close changes no figure.
     - ``release_close_reset`` and ``zero_demote_close_reset`` (top level) failed before the mend
       and pass after it, ``test_close_request`` in ``tb_alloc`` and the close tests in
       ``tb_migrate`` (unit)
   * - 77
     - Reset, Flush, Page release (Reset), the allocator's image flag section and the job-step
       tables still described the old rule, one of them the fault as behaviour, and a close
       for a demotion that can still give up would close the image for nothing.
     - L
     - The documents were brought into line. The close step of a demotion follows its last
       sample of the stop window, and a close answered with an error is listed among the job
       failures.
     - None (documents)
   * - 78
     - A close request waits as an allocator operation behind the other buffer's free, which can
       take 23 accesses, although the block is already closed.
     - L
     - A job reads the allocator's image flag and sends no close request while it is clear. The
       flag cannot rise while a job runs, and a request that finds it cleared when it is taken
       is answered at once.
     - ``test_close_request`` in ``tb_alloc`` (answer within four cycles with the flag clear) and
       ``close release`` in ``tb_migrate`` (no request once the flag is clear), both unit
   * - 79
     - A promotion to ZERO of a COLD page of empty blocks, or a rewrite that leaves a ZERO page
       ZERO, moves no chunk but would still close the image.
     - L
     - Only a job whose old entry holds chunks and that has allocated nothing sends a close
       request.
     - ``close promotion to ZERO`` (phase 2) and ``close release`` in ``tb_migrate`` (unit)
   * - 80
     - While the allocator is fenced with the image flag set, every release job of a page with
       chunks fails, and the release section did not say whether a failed page is counted or
       where the release stops.
     - L
     - No new behaviour. A failed page is not counted in RELEASED_PAGES and stops the release
       with RELEASE_ERR, as for any failed page job, and the specification (Page release,
       Errors) states that every RELEASE stops so until INIT or reset.
     - ``release error 2`` in ``tb_migrate`` (unit)
   * - 81
     - A held tenant's hold ends when its head is applied while its later lines are still being
       dropped, so a line that was never dropped is applied and later issued again, and an
       exception claim can be made twice.
     - H
     - A dropped line is replayed, never rewound, so no request restarts below an applied line.
       The hold ends only when the head has left and no line of the tenant is left in the pool,
       the pick register, the encoder or the commit queue, and a held tenant's head register
       loads nothing from its queue.
     - ``held_apply`` in ``tb_hot`` (the head is applied while its later lines are given back), the
       assertion ``a_replay_issued`` and ``held_stress`` (top level)
   * - 82
     - The old-line answer of a dropped partial line comes back after the tenant resumed and
       rewinds its request, so lines are applied twice and the write response can precede a line.
     - H
     - The entry is freed at the hold, and the tenant's old-line register marks the read for
       discard. Its answer, which carries its tenant, is thrown away with any error.
     - ``held_partial`` in ``tb_hot`` (partial lines with old-line reads out when the hold starts)
   * - 83
     - A line picked in the hold's first cycle is also freed from the pool, or an entry handed to
       the old-line register in that cycle is freed and reused by another tenant, which then gets
       the first tenant's old line merged into its data.
     - H
     - Each line has one drop point: the sequencer drops unpicked lines, the commit stage picked
       ones. From the first held cycle nothing of the tenant is picked or handed over.
     - ``held_partial`` in ``tb_hot``, with the assertions ``a_held_no_pick``, ``a_held_no_old``,
       ``a_pool_drop_owner`` and ``a_old_expected``
   * - 84
     - A held head whose request overflows is never applied, so its tenant stays held for good.
     - H
     - The hold ends when the head leaves its register, applied or dropped as parked. Replayed
       lines of a parked request are dropped at the commit stage as parked lines are.
     - ``held_overflow`` in ``tb_hot``
   * - 85
     - Dropped lines never leave the backlog, so a tenant held twice stays backed up for good.
     - H
     - The backlog is computed from the pool and credit counts, which a drop lowers.
     - ``held_two`` and ``held_three`` in ``tb_hot`` and ``held_updates_churn`` (top level), in
       which tenants are held again and again
   * - 86
     - The constant of B_t assumed that every line passes the write sequencer once. Dropped lines
       of other tenants pass it again, and the tenant under the bound can be held itself.
     - H
     - B_t derived again with the replays counted (interface specification, Writes under
       another tenant's updates).
     - The ``bounds`` case of ``make test-dv-selftest`` checks the testbench's bounds against the
       specification's figures, and ``update_hol`` checks against the new B_t
   * - 87
     - Pool entries whose old-line reads wait for their tenant's turn stay with a held tenant for
       up to N_t + R cycles, so a moving tenant is left with its own entry.
     - M
     - As finding 82: the entry is freed at once and the answer discarded.
     - ``held_partial`` in ``tb_hot``
   * - 88
     - With a hold only after 64 cycles, a tenant whose zero-bit updates each wait for a refill of
       35 to 60 cycles never gives anything back, and another tenant's writes drop to one line
       per round trip.
     - H
     - A head that waits 8 cycles for its update holds its tenant, which is above the update
       arbitration and below any refill. A tenant that was held takes only its own pool entry and
       credit until one of its heads is applied without waiting.
     - ``held_updates_churn`` (top level, every zero-bit update of tenant 0 waiting for a refill of
       normal length), and ``held_updates_top``
   * - 89
     - A tenant that waits for its turn can hold nine reads that are not in flight (its own four
       slots are outside the lending rule), so 64 slots fall short of one-line reads at ARREADY
       70 % and R = 40.
     - M
     - A read is admitted, to an own or a shared slot, only while fewer than two reads of its
       tenant wait for its address generator, counting one admitted in the cycle before.
     - ``weighted_lines_port70`` and ``weighted_lines_port90`` (top level). No rule was changed:
       with the room flags of finding 92, an instrumented copy of the testbench running
       ``weighted_lines_port95`` found the shared slots never all in use, so the slots were not
       the limit
   * - 90
     - With shared write burst entries tied to entries, a tenant waiting for its turn keeps two
       shared ones once its own free, so three such tenants again hold six of the eight.
     - L
     - A tenant's entries are counted, its first two in use being its own, and it takes more only
       while fewer than two of its closed bursts wait for their grant.
     - ``weights_mixed`` in ``tb_hot``. The design already counted the entries, and only the
       document said otherwise
   * - 91
     - Passages on the request slots, the rate of one-line reads, B_t and the known limits no
       longer held after the changes.
     - L
     - The documents were brought into line.
     - None (documents)
   * - 92
     - With answers offered to the tenants in turn at the hot unit and a refused answer using its
       cycle, each tenant is handed at most one request in four cycles, so at ARREADY 70 % the
       weight-4 tenant, which needs 0.28 one-line reads per cycle, gets 33.87 % of the beats.
     - H
     - The hot unit gives a registered room flag per tenant, and the translation cache offers
       answers only to tenants with room.
     - ``weighted_lines_port70`` (top level, failed with 33.87 % for the weight-4 tenant before),
       and the room checks of ``tb_xlat``
   * - 93
     - The ingress dispatch takes the tenants in turn in the same way, and the translation cache
       refuses a tenant with three host lookups out, so the weight-4 tenant would again get one
       dispatch in four cycles.
     - M
     - The translation cache gives a registered room flag per tenant (fewer than three host
       lookups out), and the dispatch takes turns only among tenants with room.
     - ``host_room`` in ``tb_ingress``, and ``weighted_lines_port70``
   * - 94
     - The discard of a held tenant's old-line answers keyed on the hold alone would keep an
       answer that arrives after the hold ended, and merge it into a line that reuses the entry.
     - H
     - Answers are discarded while the tenant is held or has reads out from before its hold,
       and it asks for no old line until they are all back. An assertion checks that a kept
       answer lands in a waiting entry of its own tenant.
     - ``held_partial`` in ``tb_hot`` and the assertion ``a_old_expected``. No test forces an answer
       to arrive after the hold has ended
   * - 95
     - An old-line request waiting to be handed over when the hold starts was not given a rule.
     - M
     - It is not handed over, its entry is dropped with the others, and it is not counted as out.
     - The assertion ``a_held_no_old``. No test checks that a run met the request in that register
       in the hold's first cycle
   * - 96
     - The early close of a gather at its request's last uncommitted line was undefined, and under
       one reading a 16-line write would go out in five bursts, beyond what B_t counts.
     - M
     - The gather closes early only once every line of the request has been issued and this is
       the only one not yet committed.
     - ``held_partial`` (a replayed partial line no longer keeps its gather open for 256 cycles) and
       ``gather_tenants`` in ``tb_hot``
   * - 97
     - The end of the rule that a held tenant takes only its own pool entry and credit was given
       as "no write left in the block" in one document and "in the hot unit" in another.
     - L
     - Both say the hot unit, which is what the design checks (no write of the tenant in a request
       slot).
     - None (documents)
   * - 98
     - U in B_t counted only zero-bit clears, but a zero-bit set is a field update that can miss
       and hold the tenant too.
     - L
     - U counts every line whose zero bit changes.
     - None (derivation)

