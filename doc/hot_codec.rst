Hot line codec
==============

The hot line codec turns a 64 B line into the 16 B or 32 B slot image of the hot page layout and
back. The encoding itself is defined in the interface specification (section "Line encoding").
The encoder (``imc_hot_enc``) and the decoder (``imc_hot_dec``) are fixed-latency pipelines that
take one line per cycle and have no backpressure. ``imc_hot`` uses both, and ``imc_migrate`` uses
them for its rewrite jobs.

Encoder
-------

The encoder has three stages. Every stage is a register, and ``o_valid`` follows ``i_valid``
exactly three cycles later.

===== ====================================================================================
Stage Work
===== ====================================================================================
1     Subtract the low and the high half of W0 from those of W1 to W7, as two 32-bit
      subtracts per word, and keep the borrow of the low half. Subtract V0 from the odd
      halves V1 to V15. Flag the zero words.
2     Check each word delta for the signed widths 8, 16 and 24, and whether it is zero, from
      its two halves and the borrow. Check each half delta for the signed width 8. Keep the
      low 24 bits of each word delta and the low 8 bits of each half delta.
3     AND the per-word flags into REP8, B8D1, B4D1, B8D2 and B8D3, take the first that holds
      and build the image.
===== ====================================================================================

No carry chain in the encoder is longer than 32 bits. A 64-bit subtract in stage 1 had been the
worst path of the whole design, because synthesis built it as a near ripple adder that missed the
clock by 77 ps with wire loads (``make synth``). Stage 2 never adds the borrow to the high half. The upper word of
a delta is zero when the high difference equals the borrow, and all ones when the high difference
is the borrow minus one, and the width checks need no more than that. The low half of the delta
of word k is also the delta of half 2k, so the even halves need no subtract of their own.

The image is zero padded to 32 B, so a 16 B slot takes its first 16 bytes. When no encoding holds,
``o_fits32`` is low and the image is all zero.

======================= ======= ==========================================================
Port                    Dir     Meaning
======================= ======= ==========================================================
``i_valid``, ``i_tag``  in      A line and its caller's tag (``TAG_W`` bits)
``i_line``              in      The line, byte *k* in bits ``8k+7:8k``
``o_valid``, ``o_tag``  out     Three cycles after ``i_valid``
``o_zero``              out     All 64 bytes are zero
``o_fits16``            out     REP8 or B8D1 holds
``o_fits32``            out     Any of the five encodings holds
``o_slot16_32``         out     Encoded image, 32 B
``o_line``              out     The input line, for raw slots and exceptions
======================= ======= ==========================================================

An all-zero line also reports REP8 (``o_fits16`` set), so a caller that stores zero lines by
their zero bit has to look at ``o_zero`` first.

Decoder
-------

The decoder has two stages, and ``o_valid`` follows ``i_valid`` two cycles later.

===== ====================================================================================
Stage Work
===== ====================================================================================
1     Mask the slot to its size, read the header, load a copy of the base word for each
      word and the word deltas (24 bits, sign-extended from the header's width), load the
      32-bit base and its 8-bit deltas, and flag a bad header.
2     Add the deltas to the bases (seven 64-bit and fifteen 32-bit adders) and select the
      64-bit or the 32-bit words.
===== ====================================================================================

A 64 B slot goes through the 64-bit adders, with its own words in place of the base copies and
zero deltas. Each word has its own base register, so no flop fans out to all adders and the
output select at once. The shared base had been the worst path of the decoder in the whole
design.

``o_bad`` is set for a header that the slot size cannot hold: a 16 B slot accepts only 0x01 and
0x02, a 32 B slot accepts 0x01 to 0x05, and a 0 B slot is always bad. We treat a 32 B header found
in a 16 B slot as a fault because its body would run into the next slot. ``o_line`` is undefined
when ``o_bad`` is set.

======================= ======= ==========================================================
Port                    Dir     Meaning
======================= ======= ==========================================================
``i_valid``, ``i_tag``  in      A slot and its caller's tag
``i_slot_size``         in      ``SLOT_16``, ``SLOT_32`` or ``SLOT_64``
``i_slot``              in      Slot bytes in the low S bytes, the rest is ignored
``o_valid``, ``o_tag``  out     Two cycles after ``i_valid``
``o_bad``               out     Decode fault
``o_line``              out     Decoded line
======================= ======= ==========================================================

Use in the hot unit
-------------------

The hot unit has its own read path and write path to the memory port for every tenant, so the
port's round robin chooses between the tenants' data bursts, and a burst that waits for its
tenant's turn holds up no other tenant's. Each tenant has an address generator that walks one of
its requests at a time. The request register of each read path is the head of a two-deep request
stage, so while the head waits for its grant the next burst of that tenant is already reserved and
staged behind it, and the path keeps its valid high back to back for as long as the tenant has work.
A tenant that drops its valid loses its turn, and the weights would then give it less than its
share. A new read that finds its tenant's generator idle and its stage empty is loaded in its
acceptance cycle and written straight into the request register, so an idle read reaches the
memory port no later than with one generator.

Every request that imc_xlat looks up holds one of 64 request slots until it is answered. Slots
4\ *t* to 4\ *t* + 3 are tenant *t*'s own, and the other 48 are shared. A tenant takes its own slots
first, and a shared one only while no read of it waits for its address generator and, while the
tenant is backed up (see below), no write of it waits for the write sequencer. Such requests wait
for the tenant's turn at the memory port, and more slots would not bring that turn sooner, so the
shared slots go to the tenants whose requests are in flight. Those are the tenants that the port
serves, the weight-4 tenant above all when reads are short. A lone reader can hold 52 slots. Every
write waits for the sequencer for a while, because it serves one request at a time, so the writes
of a tenant that is not backed up do not count. The rule reads a registered flag per tenant, so a
request accepted in the cycle before is not yet counted. The ready of the request input depends on
the offered tenant. The unit also reports per tenant whether a request of that tenant would have
been admitted in the cycle before (``o_req_room``, a register that is clear in reset), and imc_xlat
offers only the answers of tenants with room. A slot taken or freed shows in the flag a cycle
late, so the flag is a hint and the ready stays exact. When imc_xlat offers an answer on a stale
flag and it is refused, imc_xlat offers another tenant's in the next cycle. A rewrite job of
imc_migrate takes no slot, because it reads and writes its page through its own paths.

The table is sized for one-line reads. A tenant that waits for its turn at the memory port holds
at most about five reads that are not in flight (two in its request stage, one in its generator
and one or two waiting for it), so even with every tenant waiting at least 44 slots are left for
reads in flight, as many as the memory port's 44 shared read slots, which carry all tenant data.
The rate up to which one-line reads then keep their weights is derived in ``memport.rst`` (Tenant
arbitration).

An old line for a partial write waits in its tenant's old-line register and goes into that tenant's
request stage ahead of the tenant's next host burst. The write sequencer asks for an old line only
when its tenant's old-line register is free, so its one old-line request register never waits on
a busy path.

The generators share the beat buffer (256 beats) and 64 burst records, and one burst enters a
request stage per cycle, the generators taking turns. A burst is issued only when the buffer has
room for all its beats, so R data needs no backpressure. Every tenant has a fixed reservation of
16 beats and one burst record, and the shared pool is the rest (192 beats and 60 records). A burst
takes beats from its tenant's reservation first and the rest from the shared pool, and a record
likewise. So a tenant always has room for one 16-beat burst of its own once its earlier bursts have
returned, whatever the others hold.

The buffer is sized for the weights. While a tenant waits for its turn at the memory port, both
its staged bursts hold their beats, so the four tenants can hold 4 x 2 x 16 = 128 beats without a
burst in flight. The turn tenant must keep its path valid on top of that, with up to four 16-line
reads in flight (its 64-line read buffer), which takes another 64 beats. With 128 beats the
weight-4 tenant could not stage its next burst and got about 30 % instead of 40 % at weights 1
to 4 (``weighted_reads``). For example, tenant 1 with 10 beats in use issues a 16-beat
burst with 6 beats of its reservation and 10 shared ones.

An R beat that finds the beat buffer empty goes straight into the head
register. The slot extract is a byte shift of the head beat by ``(i * S) mod 64`` and feeds the
decoder directly, and the decoder output is the read buffer write. A beat behind others waits
in the beat buffer (a register-file macro), and the head then reads it one cycle ahead. Zero
lines wait in a four-entry queue and go through the decoder as 64 B slots of zeros in cycles
with no beat. The queue takes the decoder ahead of the head beat when it is full or when its head
has waited 16 cycles, so another tenant's stream of beats cannot hold a zero line back. The
head beat then waits, and its beats already have their room in the buffer. The lines a beat holds (from the first line of its burst or its slot boundary, up
to the next boundary or the last line) are worked out as the beat arrives and kept with it, so
loading the head is a select.

The write sequencer reads the lines of one request at a time from the write buffer, one line per
cycle, into an eight-entry line pool. A tenant is *backed up* while its backlog reaches 18, or
while the head of its commit queue waits for a field update. The backlog counts the tenant's lines
from their issue until the commit stage applies them, and the beats of its open gather and of its
closed bursts that the port has not granted. Counting from the issue raises the flag before the
lines on their way open more bursts. A tenant whose bursts the port takes at once stays below
about 15 (ten lines between the pool and the commit stage, an open gather and a burst in its
request register), so only a tenant that waits for its turn at the port reaches 18. It then has
two bursts waiting and the lines of a third on their way. The flag is registered. While a tenant
is backed up:

- none of its requests is loaded;
- a request of it under sequencing steps aside while a request that can be loaded waits, and
  later resumes from the line it stopped at;
- it takes no shared pool entry and no shared commit credit, only its own.

A request that stepped aside because its tenant backed up is loaded ahead of new requests once
the tenant is clear, so the tenant's path is refilled before a tenant that only borrows the port
gets a request in. Within each of the two groups the tenant with the smallest backlog goes first,
because the port has just drained it, and the requests of one tenant take turns. The order of
the tenants comes from the backlogs of the cycle before the choice. A request also steps aside at
once while its tenant's old-line register is busy, and after 16 cycles without a pool entry, in
both cases only while a request that can be loaded waits.

So the sequencer keeps the write paths of the tenants that the port serves topped up, and the
port's deficit round robin alone sets the shares. That holds while the sequencer's one line per
cycle is more than the write channel takes from the hot unit, which is the case with 64 B slots,
where a line is a beat. With 16 B or 32 B slots a beat carries four or two lines, so the sequencer
can be slower than the write channel. The port is then not the bottleneck for those writes, and
their shares follow the sequencer's order, not the weights.

We chose the limit by measurement (``make test-hot``, the simulator run of seed 1). At 12 or 14 a
lone writer backs up and loses 7 to 23 % of its rate, and at 16, 18 and 20 the weight-4 tenant of
``weights_mixed`` gets 37.9, 38.4 and 38.1 % of the beats. At a limit of 16, taking the requests
in turn instead of the emptiest tenant first gave it 37.2 % against 37.9 %.

The next request is chosen a cycle ahead into a register, from flops only, which keeps the search
over the 64 slots off the paths into the request under sequencing and the request table. In the
next cycle the registered request is loaded, or counts as waiting for a step-aside, only if it
still asks in the group it was chosen from and its tenant is still clear, so a request whose
state changed in between is never loaded. The choice thus lags the slot state by one cycle.
When a request ends or steps aside, the next one is still loaded in the following cycle, so a
busy sequencer loses no cycle. A lone write would lose one, so a request whose pending flag has
just risen is loaded at once if the sequencer is idle, nothing could be chosen in the cycle
before, and it is the only request that asks. The lag then shows only where a request waits for
its tenant to be clear again, or arrives while others wait.

On the write side, ready lines are picked into a register in front of the encoder, oldest first,
so the lines of a request reach the commit stage in address order and can be gathered. The encoder
output goes into an eight-entry commit store, and the pick holds one credit for every entry, so
the encoder never needs to stall. Each tenant keeps the order of its own lines in the store, and
the write rules are applied to the tenant heads in turn. The oldest line of each tenant sits in a
head register with its metadata and its place in the store, so the write rules start from flops.
A line enters the head register straight from the encoder when its tenant holds no other line, and
otherwise from the tenant's queue when the line ahead of it is applied. A head that needs a
zero-bit update or an exception claim waits in its own tenant's queue only. The tenants' updates
take turns at imc_xlat, and an update that imc_xlat refuses (because that tenant's miss registers
are busy) is withdrawn for the next tenant's. A zero-bit update is applied in the cycle it is
accepted, as before, so the gathering of slot writes into bursts is unchanged. The choice among the
tenant heads is made a cycle ahead into a register, which keeps the arbiter off the path from the
head through the write rules into the write burst entries. A head stays ready until it is applied,
so the choice is still valid when it is used.

A head whose update misses in the translation cache can wait for thousands of cycles, and the
lines its tenant picked before would keep their commit credits and pool entries all that time,
shared ones included. So a tenant whose head has waited for its field update (a zero-bit set or
clear, or an exception claim) for ``UPD_HOLD_WAIT`` = 8 cycles in a row is *held*, and it gives
back every line behind that head. The eight cycles cover the turns of the other tenants' updates
at imc_xlat, and no entry refill is that short, so a refused update (a miss) always leads to a
hold. A head that waits for a write burst entry does not hold its tenant. The hold is registered
in the commit stage. While a tenant is held:

- none of its requests is loaded, and a request of it under sequencing steps aside at once,
  whether or not another request waits, and later resumes from the line it stopped at;
- none of its lines is issued or picked, and no old-line read of it is handed over;
- it counts as backed up for the request slots;
- its head register takes nothing from its commit queue. The head itself can still be applied.

Every line behind the head is dropped at exactly one point. A line that was already picked (in
the pick register, the encoder or the commit queue) is dropped by the commit stage as it reaches
or sits in the tenant's queue, one line per cycle over all tenants and oldest first. Its store
entry is freed, and its commit credit returns to the sequencer as a second credit return beside
the applied head's. Once the commit stage has given back every such line of the tenant, the
sequencer drops the tenant's pool entries one per cycle, oldest first: those that hold their
data, those waiting to ask for an old line and those whose old line was asked for. An entry
waiting for write buffer data is dropped once the data has arrived. A tenant can have several
old-line reads out, because its old-line register frees when its read enters the request stage,
so the sequencer counts them. Every answer of a held tenant is thrown away, errors included, and
the tenant asks for no old line until all its reads are back. The answer carries its tenant,
because the pool entry it names may already serve another tenant.

A dropped line's request and line go into the tenant's replay queue (ten lines, because a tenant has
at most five pool entries and five credits). A drop changes no request state, so the line still
counts as issued and not yet committed, and the request's flags and its restart line stay as they
are. The pool and credit counts fall, so the backlog falls with them. The hold ends when the head
has left its register (applied, or dropped because its request parked or the line is bad) and no
line of the tenant is left in the pool, the pick register, the encoder or the commit queue. The
replay queue then goes first, one line per cycle, ahead of the request under sequencing, and none of
the tenant's requests is loaded until the queue is empty. A replayed line reads the write buffer at
its request's buffer base plus its offset from the request's first line. A replayed line of a parked
request is dropped at the commit stage as other parked lines are. From the start of a hold until one
of its heads is applied without having waited for an update, or until no request slot of the hot
unit holds a write of it, the tenant takes only its own pool entry and commit credit, so a tenant whose updates keep
missing gives back at most one line in each later hold.

For example, tenant 0 writes lines 0 to 15 and its head, line 4, waits for a zero-bit clear that
misses. Lines 5 to 8 wait behind it in the commit stage and lines 9 to 13 in the pool, and the
request is under sequencing at line 14. Eight cycles later tenant 0 is held. The request steps
aside at line 14, the commit stage gives back lines 5 to 8 in four cycles and the pool then gives
back lines 9 to 13. Another tenant now finds five commit credits and five pool entries, as if
tenant 0 were idle. When the clear is applied and line 4 has gone, tenant 0 issues lines 5 to 13
again and then resumes its request at line 14. Full lines go again in the order they were issued,
so they still reach the commit stage in address order. A partial line can come later, after its
old line, and its gather then closes early.

Slot writes are gathered straight into a write burst entry, which holds up to four beats with
their strobes. There are sixteen entries, two for every tenant and eight shared, kept in a
register file of 64 beats. Entries are counted, not owned, so a tenant's first two entries in use
are its own whichever they are, and it takes at most three shared entries.

A tenant whose bursts wait for its turn at the port still takes shared entries, because the lines
behind its waiting bursts have to wait somewhere, and in a burst entry they hold no commit credit
or pool entry that another tenant needs. The entries are not what keeps the weight-4 tenant of
``weights_mixed`` below 40 %. Its write path is empty mostly while its next burst is still on its
way through the write sequencer, which serves one request at a time, and seldom because its head
waits for an entry.

Every tenant has its own open gather, so the commit stage can take the tenants' lines in turn and
each tenant's lines still build up its own burst. A line is appended to its tenant's
gather when it belongs to the same request and lands in the last beat of the gather or the next
one. The gather closes when one of these happens:

- it holds four beats and the top byte of the fourth one is written;
- it holds the last line of its request, or, once every line of its request has been issued, the
  one line of the request not yet committed (a line that goes again after a hold can come after
  the request's last line);
- the head of its tenant's commit queue does not land in it (another request, an exception
  line, a zero line, or a break in the slot addresses);
- its tenant's commit queue and write path have both been empty for 256 cycles.

The last rule keeps a burst open while the write sequencer serves other tenants' requests, each
of which can take 16 cycles before it steps aside, so the wait can last a few hundred cycles.
The request needs the rest of its lines before it completes anyway, and while the tenant's path
still has a burst to send, a longer wait costs it nothing, so the count starts only once the
path is empty. For
example, four tenants writing 16 full lines each to 64 B slot pages send four bursts of four
beats each, whatever the order in which their lines reach the commit stage.

A tenant takes an entry when its first line opens a burst, so the choice among the tenant heads
only names a tenant that can get an entry or whose head lands in its open gather, and a gathered
burst never waits for room. A head of the tenant applied in the current cycle may still open a
burst, so it is chosen again in the next cycle only with room. Each tenant keeps its closed
entries in order, and the oldest drives the request register of the
tenant's write path while the next one waits behind it, so the path stays valid back to back.
When the port grants a path, the entry joins a grant-order queue, and the write data stream sends
the beats of the entry at its head, read from the register file one beat ahead into the output
register. The port takes write beats in grant order, so the two orders agree, and a burst that
waits for its tenant's turn holds no other tenant's beats. An entry is freed by its last W beat.

Slot writes reach the register file through a write stage, one cycle after the commit stage
offers them, so the choice of entry, beat and write mask ends at flops. A staged beat never needs
forwarding, because its entry closes in the staging cycle at the earliest and its first read
comes three cycles later, behind the closed-entry queue, the path's request register and the
grant-order queue.

One tenant whose updates are held up must not take the resources that the others need, so the
shared ones are split:

=============================== ==================================================================
Resource                        Split between the tenants
=============================== ==================================================================
Request slots (64)              Four per tenant, 48 shared. A shared slot goes only to a tenant
                                with no read waiting for its address generator and, while it is
                                backed up or held, no write waiting for the sequencer.
Write pool line entries (8)     One per tenant, the rest shared. A backed-up tenant takes only its
                                own, and so does a tenant from the start of a hold until one of
                                its heads is applied without waiting. A held tenant gives back
                                every entry.
Commit credits (8)              One per tenant, the rest shared, under the same rules as the pool.
                                A held tenant keeps only its head's credit.
Write sequencer                 A backed-up or held tenant's requests are not loaded. A request
                                steps aside while a request that can be loaded waits: at once when
                                its tenant backs up or its old-line register is busy, after 16
                                cycles without a pool entry. A held tenant's request steps aside
                                at once. It later resumes from the line it stopped at, ahead of
                                new requests if its tenant had backed up or was held. Lines given
                                back go first, one per cycle.
Beat buffer (256 beats)         16 beats per tenant, 192 shared
Burst records (64)              One per tenant, 60 shared
Write burst entries (16)        Two per tenant, eight shared, at most three shared per tenant. A
                                tenant's first two entries in use count as its own.
=============================== ==================================================================

A tenant with one entry or credit in use takes another only while more are free than the tenants
with none in use still keep. A lone writer therefore has five credits against the seven-cycle
round trip from the pick to the commit, and it streams at about five lines in seven cycles
(``backlog`` below: 2,139 W beats of full lines in 3,000 cycles).

The figures below come from the unit testbench (``make test-hot``, the simulator run of seed 1)
with a memory that answers after 10 cycles and grants a valid path in every cycle. The streaming figures
depend on the page contents, which differ from seed to seed. A streaming figure counts the cycles
from the first line to the last one at the read buffer, or from the first write buffer read to
the last W beat, and includes the zero lines and exceptions of the page read.

================================================== ===========
Measurement                                        Cycles
================================================== ===========
Request accepted to read request valid             2
R beat to read buffer write                        3
Last read buffer write to completion               1
Read of 64 lines, 16 B slots                       69
Read of 64 lines, 32 B slots                       69
Read of 64 lines, 64 B slots                       69
Write of 64 full lines, 64 B slots (58 W beats)    107
================================================== ===========

Verification
------------

The unit testbench (``dv/unit/hot/tb_hot.sv``) also refuses every field update of tenant 0 for about
a thousand cycles while tenant 0 has up to ten writes (four in the seed 1 run) that need zero-bit
updates and exception claims, and tenants 1 to 3 write four full lines at a time, one write each.
Each of those writes must finish within 200 cycles (seed 1: 64, 72 and 84 cycles worst), and none
of tenant 0's may finish while its updates are refused. The memory model of the testbench grants
the four read and the four write paths in a random order, at most one read and one write per
cycle, and applies the W beats in grant order, so a beat sent out of that order lands on the wrong
address and fails the page checks. In the weight cases each channel goes instead to the valid path
with the largest smooth weighted round-robin credit at weights 1 to 4, so a tenant whose path is
empty when a grant comes loses that grant for good. A request that the unit refuses is withdrawn
and offered again a few cycles later, as imc_xlat offers another tenant's answer. These cases test
the per-tenant paths and the shared stages in front of them (seed 1 figures):

=================== ================================================================== ===============
Case                What it does                                                       Seed 1
=================== ================================================================== ===============
``gather_tenants``  All four tenants write lines 0 to 15, then 16 to 31, of a 64 B     8 bursts per
                    slot page each at once, with write addresses taken in 12 % of      tenant, all of
                    cycles and write data in every cycle. Every tenant's 32 lines      four beats
                    must leave in exactly 8 bursts.
``hol``             Tenant 0's read and write paths are refused for 2,000 cycles.      Worst 142
                    Tenants 1 to 3 keep two 16-line reads or 4-line writes each in     cycles, none of
                    flight, and each must finish within 200 cycles.                    tenant 0's
``reserve``         Tenant 0 holds beats with refused 16-beat reads. Tenants 1 to 3    Worst 179
                    read 16 lines at a time within the same bound.                     cycles
``step_aside``      Tenant 0's partial write waits for old lines on a read path        80 cycles
                    granted once in 300 cycles. A full-line write of tenant 1 must
                    finish within 300 cycles.
``zero_starve``     Tenants 1 to 3 keep the decoder busy with beats while tenant 0     12 cycles
                    reads one zero line, which must finish within 60 cycles.
``weights_hot``     16-line reads, four open per tenant, read addresses taken in 3 %   10.3, 20.5,
                    of cycles, 24 to 40 cycles of latency. Each tenant's share of the  29.8 and 39.4 %
                    beats must be within two points of 10, 20, 30 and 40 %.
``weights_lines``   One-line reads, eight open per tenant, read addresses taken in     10.0, 20.0,
                    20 % of cycles, the same latency and bound.                        30.0 and 40.0 %
``weights_mixed``   16-line requests, eight open per tenant, half of them full-line    10.6, 20.7,
                    writes, read addresses taken in 3 % and write addresses in 12 %    30.3 and 38.4 %
                    of cycles. Shares of the beats of both channels, the same bound.   (the same for
                                                                                       tenant 3 in
                                                                                       Verilator)
``slots``           Tenant 0's reads wait at its refused read path, two in the         4 and 52 slots
                    request stage and one in the generator, so its fifth read must be
                    refused while a read of tenant 1 is taken. Then, with 300 cycles
                    of latency and every read of tenant 0 in flight, it must get 52
                    slots.
``backlog``         Tenant 1 streams 16-line full-line writes, four open, with every   2,139 alone,
                    path ready, alone and then beside up to eight writes of tenant 0   2,138 beside;
                    held at its refused write path. It must keep 90 % of its lone W    worst 125 and
                    beat rate, and each write must finish within 160 cycles (the 64    136 cycles
                    lines of four writes at five lines per seven cycles, then about
                    63 cycles from the last line's issue to its completion).
``held_updates``    As ``backlog``, but each write of tenant 0 begins with a line that 2,139 alone,
                    needs a zero-bit update and is mostly zero lines, and every field  2,139 beside;
                    update of tenant 0 is refused, so tenant 0 is held and gives its   worst 125 and
                    lines back. The same bounds. Once let go, every write of tenant 0  128 cycles
                    must finish and read back correctly.
``held_two``        As ``held_updates`` with tenants 0 and 2 held                      2,130 beside,
                                                                                       worst 128
``held_three``      As ``held_updates`` with tenants 0, 2 and 3 held                   2,141 beside,
                                                                                       worst 135
``held_partial``    Tenant 0 writes a line that needs a zero-bit update and 15 lines   2 reads out, 3
                    with random strobes, and its update is refused. Reads take 150     answers thrown
                    cycles, so old-line reads are out when the hold starts, and at     away, done in
                    least one answer must be thrown away. Let go 400 cycles later, the 154 cycles
                    write must finish within 300 cycles.
``held_apply``      Ten writes of tenant 0 with a refused zero-bit update, each let    9 heads applied
                    go one cycle later than the last, from two cycles before its hold  while giving
                    on. A head must be applied while its tenant still gives lines      back, slowest
                    back, and each write must finish within 160 cycles.                87 cycles
``held_overflow``   Tenant 0 writes 16 raw lines to a page of 16 B slots with no room  Parked after 77
                    for an exception, and its claim is refused. Let go, the claim      cycles
                    overflows while tenant 0 is held, and the write must park at its
                    first line within 120 cycles.
``held_only``       Tenant 0's one write stalls under sequencing behind its waiting    70 and 105
                    head. Once held, the request must step aside with no other         cycles
                    request waiting, and a 16-line write of tenant 1 must finish
                    within 120 cycles. Let go, tenant 0's write must finish within
                    160 cycles.
``held_reset``      The unit is reset in the cycle after tenant 0's hold starts, with  60 and 65
                    tenant 1 streaming. A write of each tenant must then finish        cycles
                    within 160 cycles.
=================== ================================================================== ===============

After every request offer the testbench checks that the offered tenant's room flag in the next
cycle equals the ready of the offer (``make test-hot``, simulator seed 1: 24,420 offers, 13,098 of
them refused). The testbench also checks the encoder against a reference model written from the
interface specification, flag by flag and byte by byte, for random lines of every encoding and for
lines with a delta exactly at each width limit (127 and -128, 32,767 and -32,768, 2\ :sup:`23` - 1
and -2\ :sup:`23`) or one past it. Every encoded line is decoded again in the next stage, one line
per cycle, with the unused bytes of a 16 B or 32 B slot filled with noise, and must come back
unchanged. The decoder also sees every header below 8 and a spread of others in 0 B, 16 B and
32 B slots, against the same model.

Known limits
------------

- A gather whose request stopped on an overflow gets no more lines and keeps its beats for 256
  cycles after its tenant's write path has emptied, which delays that request's last write
  response by as much. Closing it at the overflow mark would avoid that.

- ``step_aside`` also passes with one shared read path, so it does not show the sequencer
  waiting on another tenant's turn at the memory port. That case needs the port's weights.

- A head that waits less than ``UPD_HOLD_WAIT`` cycles for each update does not hold its tenant,
  which then keeps the shared credits and pool entries it took for those few cycles. A claim
  whose answer takes longer than that (imc_xlat busy with lookups) holds its tenant like a miss,
  and up to nine lines go again.
- After a hold the tenant asks for no old line until every old-line read it had out has come
  back, which can take its turn at the memory port. Its partial lines wait that long.
- Partial lines can go again out of address order, so their slot writes break into more bursts
  than the same write without a hold.

- A line that needs an exception claim holds the head of its tenant's commit queue until
  imc_xlat answers, and the claim is sent only when its request has no other entry update
  outstanding. Later lines of the same tenant wait behind it for that time. Claims are rare (at
  most eight per page between relayouts), so we accepted the stall to avoid matching responses
  by line.
- The rule that a 16 B slot holding a 32 B header is a decode fault is not yet in the interface
  specification.
- ``make test-hot`` runs the testbench from reset only. A run with the unit starting from a
  random state needs a simulator option that names the unit, which the build does not pass yet.
