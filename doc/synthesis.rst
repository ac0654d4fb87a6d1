Synthesis and timing
====================

We synthesize the block for the ASAP7 reference flow at the slow corner and time the netlist
against the 320 MHz clock (3,125 ps). ``make synth`` builds the whole design from ``rtl/imc.f``
with ``imc_top`` as the top. ``make synth-unit UNIT=name`` builds one unit from
``rtl/imc_<name>.f``, for ``alloc``, ``memport``, ``regs``, ``hot``, ``xlat``, ``cold``,
``ingress`` and ``migrate``, and ``make synth-units`` runs them all in turn. The commands live in
``tools/``, and tools/README.rst names the tool that runs them.

Flow
----

The RAM wrappers map every array over 4,096 bits to the platform's fakeram and fakeregfile
macros. Their simulation models (``rtl/macros.f``) are taken out of the source list before
synthesis, so each macro stays a black box and is timed by its own Liberty file. An array above
4,096 bits that is not behind a wrapper stops the run, as it does in the layout flow.

The standard cells are the ASAP7 RVT libraries of the slow corner (SS, 0.63 V, 100 C). We chose
RVT alone because it is the layout flow's primary threshold voltage, so a path that needs LVT to
close shows up now rather than later. The macros have one Liberty file for all corners
(typical, 218 ps from clock to read data), which is the platform's own choice. Cells that the
layout flow keeps out of the design (the platform's ``DONT_USE_CELLS``) are kept out here too.
Registers keep the polarity of the RTL, so that equivalence checks can pair them. The technology
and cell LEF files and the platform's wire resistance and capacitance feed the wire estimate. The
platform is read from ``$FLOW_HOME/platforms/asap7`` (``SYNTH_PLATFORM``), and a missing library,
LEF or constraint file stops the run before synthesis starts.

These make variables change a run:

========================= ============ ==================================================
Variable                  Default      Use
========================= ============ ==================================================
``SYNTH_THREADS``         ``nproc``    Threads of the synthesis run
``SYNTH_VT``              ``RVT``      Threshold voltage of the standard cells
``SYNTH_MEMORY_MAX_BITS`` 4096         Largest array that may be built from flops
``SYNTH_TOP``             ``imc_top``  Top of ``make synth``
``SYNTH_TOP_LIST``        rtl/imc.f    Source list of ``make synth``
``SYNTH_SDC``             syn/imc.sdc  Constraints
``SYNTH_OUT``             build/syn    Folder of the results
``SYNTH_TIMEOUT``         3600         Seconds before a run is stopped and fails
``SYNTH_DERATE``          0.1          Share by which paths between registers are
                                       lengthened while the netlist is built
========================= ============ ==================================================

Each run writes its results to ``build/syn/<top>/``:

============================ ====================================================
File                         Contents
============================ ====================================================
``<top>.v``                  Netlist
``summary.txt``              Cells, registers, macros, the slack figures below
                             and the ten worst endpoints
``timing.txt``               The ten worst paths in full
``endpoints.txt``            Every timing endpoint with its slack and worst start
``endpoints_no_wires.txt``   The same without wire loads
``netlist_*.txt``            The ten worst paths, both endpoint lists and the
                             results of the written netlist timed again
                             (``netlist_timing.txt``,
                             ``netlist_endpoints.txt``,
                             ``netlist_endpoints_no_wires.txt``,
                             ``netlist_results.txt``)
``estimate.txt``             The latest paths by the layout estimate, and the
                             largest operators
``results.txt``              Cells, area and slacks as synthesis reports them
``cells.txt``                Cell usage
``memories.txt``             Arrays that were built from flops
``synth.log``                Messages of the run
``netlist_timing.log``       Messages of the second timing
============================ ====================================================

After synthesis the target reads the written netlist back in a second run of the tool and times
it again, as written, with the same libraries, wire model and constraints. The summary script
fails the run if a report it reads is missing, empty or holds a line it cannot parse, if the
netlist is missing, if the worst endpoint of either timing disagrees with its reported worst
slack, and if the four endpoint lists do not name the same endpoints. A run with a negative slack
in any of the four ends with an error, after all files are written. The whole design
(about 935,000 cells) took about eight minutes of CPU time and the largest unit (``imc_migrate``)
under two. On two threads of a loaded machine the whole design took from 16 to over 30 minutes,
and one run at the earlier limit of 30 minutes was stopped while it wrote its netlist.

Each summary shows four views of timing:

* The synthesis run's own report times its netlist with an ideal clock, wire loads estimated
  from fan-out and no repair.
* The written netlist is timed again with the same wire model. This timing sees loads that the
  run's own report can leave out. On commit 29c31c2 the run gave the write mask pins of the hot
  beat store +654.5 ps in the whole design, while the written netlist missed there by 1,811.8 ps.
* Both netlists are timed without wire loads, which shows what the logic depth alone costs. The
  two have agreed at every endpoint in every run so far. A path that fails here has too many
  levels of logic for one cycle, and only the RTL can fix it, unless the miss comes from a small
  cell that drives the pins of many cells or macros. Their capacitance still counts here, and
  layout is expected to buffer such a net.
* The layout estimate of synthesis adds wires, a clock tree and the buffering and sizing that
  layout is expected to do. It also lets input paths start later by the depth of the clock tree.

The summary's worst slack and failing endpoints take every endpoint at its lowest slack over the
first three views, and these figures pass or fail a run.

Synthesis builds each path just fast enough for its layout estimate and spends the rest on area. Its
netlist still has high fan-out nets driven by small cells, which layout is expected to buffer and
size, and most of the gap between the figures with and without wires comes from them. Which paths
are left that close to the clock changes from run to run, and a small change in one unit can move
paths of another by a hundred ps or more. We therefore build every path between registers as if
it were 10% longer (``SYNTH_DERATE``), which leaves room for the wire loads of the unbuffered
netlist. The clock and the constraints stay as they are, and the netlist is still timed against
3,125 ps. On commit 29c31c2 the whole design met the clock with the derate, but for the write
mask pins under Failing paths, and missed it by 336.8 ps without it (``make synth`` and ``make
synth SYNTH_DERATE=0``). The derate cost 0.1% of the area (201,583.5 um2 against 201,310.3 um2).

Constraints
-----------

All constraints are in ``syn/imc.sdc``, in ps and fF as in the libraries. The same file serves
layout, and OpenSTA 3.1 read it against the ``imc_migrate`` netlist without a warning. There are
no false paths, multicycle paths or other timing exceptions. Every port but ``i_clk`` gets a
minimum and a maximum delay.

========================== =============== ====================================================
Constraint                 Value           Reason
========================== =============== ====================================================
Clock ``core_clock``       3,125 ps        On ``i_clk``, the only clock of the block
Port delay reference       first register  Port delays count from the clock at the clock pin
                                           of the unit's first register by name
Setup uncertainty          50 ps           Skew and jitter of a clock tree not yet built
Hold uncertainty           20 ps           Margin for hold repair in layout
Input delay, maximum       1,042 ps        A third of the period for the logic in front of us
Input delay, minimum       30 ps           A flop at the fast corner driving the port directly
Output delay, maximum      1,042 ps        A third of the period for the logic behind us
Output delay, minimum      -20 ps          Hold time of a flop right behind the port
Input drive                ``BUFx2``       A plain buffer in front of every input
Output load                2 fF            About three flop inputs over a short wire
========================== =============== ====================================================

A path from an input to a flop therefore has two thirds of the period, and a path from an input
to an output one third. The registers on the other side of a port sit on the same clock tree as
ours, so each port delay counts from the clock's arrival at one of our own registers, the first
by name (``-reference_pin``). With an ideal clock this is the clock edge, and synthesis warns
that it takes it so. After the tree is built it adds the tree's latency at each corner, which a
neighbour on the same tree would see too. Counted from the ideal edge instead, every input would
miss hold by the whole insertion delay (about 160 ps at WC in ``imc_memport``), and every output
would meet hold by that much too easily. The reset ``i_rst_n`` is synchronous and reaches data pins only, so it is
constrained and timed as one more data input. When a unit is built alone, every one of its
inputs gets the same budget, which is harsh for the configuration inputs that are flops in
``imc_regs`` at the top. Their failures at unit level are listed below but do not appear in the
whole design.

Results
-------

Every figure below was measured by the make target named in its row. The rows with a derate of
10% come from the default runs, and the rows marked "off" from the same targets with
``SYNTH_DERATE=0``, which wrote to a separate folder (``SYNTH_OUT``). The rows of ``imc_hot``
were run on commit 17c9521, which adds the write stage of the beat store, with
``SYNTH_THREADS=2``, and all other runs had ``SYNTH_THREADS=4``. The same inputs give the same
netlist at any number of threads. The rows of ``imc_memport`` and ``imc_top`` were run on commit
29c31c2, the tree with the per-tenant hot read and write paths. The rows of ``imc_alloc``
were run on commit bebb1d1, after the allocator's last change (its idle output waits for the
figures of the last operation). The rows of ``imc_regs``, ``imc_xlat``, ``imc_migrate``,
``imc_cold`` and ``imc_ingress`` were run on commit e955fa9, except the derate rows of
``imc_cold`` and ``imc_ingress``. Those two were run on the tree before the last changes of the
translation cache, registers, migration engine and allocator, which holds the same sources of
both units and the same package, shared RTL, constraints and flow scripts. From e955fa9 to
29c31c2 the sources of these units, the shared RTL, the macros, the constraints and the flow
scripts did not change, but for the allocator's RTL at bebb1d1. The package changed only the
memory port's requester numbers, which the other units name in comments alone. "Worst slack"
and "Failing" are those of the synthesis run's own report. "Timed again" gives the worst slack
and the number of failing endpoints of the written netlist timed again with wire loads, which
the make targets did only in the runs of ``imc_hot``. The figure of ``imc_top`` in that column
came from a script outside the make targets (Failing paths). "Without wires" gives the same of
the netlist without wire loads. Every run gave four warnings, all of them the note that the port
delays take the ideal clock edge at their reference pin (Constraints above), and the second
timing of ``imc_hot`` gave the same four.

=========== ====== ======= ========= ====== =========== ======= ============= ============= =============== ===============================================
Top         Derate Cells   Registers Macros Worst slack Failing Timed again   Without wires Layout estimate Measured by
=========== ====== ======= ========= ====== =========== ======= ============= ============= =============== ===============================================
imc_alloc   10%    30,269  6,978     0      +291.8 ps   0       not run       +505.6 ps, 0  +12 ps          ``make synth-unit UNIT=alloc``
imc_alloc   off    30,165  6,978     0      +58.9 ps    0       not run       +363.5 ps, 0  +152 ps         ``make synth-unit UNIT=alloc SYNTH_DERATE=0``
imc_memport 10%    28,009  5,856     0      +249.5 ps   0       not run       +398.7 ps, 0  +2 ps           ``make synth-unit UNIT=memport``
imc_memport off    26,968  5,856     0      +14.6 ps    0       not run       +212.3 ps, 0  +18 ps          ``make synth-unit UNIT=memport SYNTH_DERATE=0``
imc_regs    10%    30,895  6,804     0      +440.1 ps   0       not run       +528.5 ps, 0  +29 ps          ``make synth-unit UNIT=regs``
imc_regs    off    33,033  6,804     0      +246.6 ps   0       not run       +510.7 ps, 0  +38 ps          ``make synth-unit UNIT=regs SYNTH_DERATE=0``
imc_hot     10%    143,198 33,263    25     +288.6 ps   0       +289.9 ps, 0  +672.4 ps, 0  +37 ps          ``make synth-unit UNIT=hot``
imc_hot     off    144,527 33,263    25     +61.9 ps    0       +34.6 ps, 0   +533.2 ps, 0  +89 ps          ``make synth-unit UNIT=hot SYNTH_DERATE=0``
imc_xlat    10%    137,213 34,878    4      +191.6 ps   0       not run       +529.1 ps, 0  +9 ps           ``make synth-unit UNIT=xlat``
imc_xlat    off    137,086 34,878    4      +67.6 ps    0       not run       +447.3 ps, 0  +4 ps           ``make synth-unit UNIT=xlat SYNTH_DERATE=0``
imc_cold    10%    230,797 50,716    56     +130.0 ps   0       not run       +795.1 ps, 0  +12 ps          ``make synth-unit UNIT=cold``
imc_cold    off    230,928 50,716    56     +103.6 ps   0       not run       +647.3 ps, 0  +69 ps          ``make synth-unit UNIT=cold SYNTH_DERATE=0``
imc_ingress 10%    200,017 28,317    68     +76.1 ps    0       not run       +506.6 ps, 0  +16 ps          ``make synth-unit UNIT=ingress``
imc_ingress off    199,511 28,317    68     -119.3 ps   59      not run       +431.5 ps, 0  +59 ps          ``make synth-unit UNIT=ingress SYNTH_DERATE=0``
imc_migrate 10%    380,145 87,038    136    +163.8 ps   0       not run       +635.0 ps, 0  +85 ps          ``make synth-unit UNIT=migrate``
imc_migrate off    380,694 87,038    136    -156.9 ps   184     not run       +479.7 ps, 0  +141 ps         ``make synth-unit UNIT=migrate SYNTH_DERATE=0``
imc_top     10%    935,189 198,935   233    +2.0 ps     0       -1,811.8, 576 -1,059.0, 576 +146 ps         ``make synth``
imc_top     off    933,879 198,935   233    -336.8 ps   3,190   not run       -1,248.4, 576 +0 ps           ``make synth SYNTH_DERATE=0``
=========== ====== ======= ========= ====== =========== ======= ============= ============= =============== ===============================================

The whole design holds ``imc_cold`` inside ``imc_migrate``, so the cold codec now appears in three
rows. The macros are 16 ``fakeregfile_128x64`` with 9 ``fakeregfile_64x64`` in ``imc_hot``,
``fakeregfile_64x64`` in ``imc_ingress``, ``fakeram7_256x256`` in ``imc_xlat``, 24
``fakeregfile_128x64`` with 32 ``fakeregfile_64x64`` in ``imc_cold``, and 80 more
``fakeregfile_128x64`` in ``imc_migrate`` besides its ``imc_cold``. The whole design holds all of
them (233).

Failing paths
-------------

**Write mask of the hot beat store** (``make synth``, commit 29c31c2)

The rows of ``imc_top`` come from commit 29c31c2, on which the beat store of the hot write gather
(``u_hot.u_commit.u_burst.u_beats``, nine ``fakeregfile_64x64``) was written in the cycle of the
offer. There the path from the commit's lane register ``u_commit.lane_r`` through the tenant's
gather state to the store's 576 write mask pins fails without wire loads (-1,059.0 ps). It is
1.0 to 1.6 ns of logic, after which one small cell drives 144 mask pins, about 720 fF with no
buffer. The run's own report gives these pins +654.5 ps with wire loads, so its worst slack
(+2.0 ps) leaves them out. The written netlist, timed again with the libraries, wire model and
constraints of the run by a script outside the make targets, misses there by 1,811.8 ps. Many
other endpoints came out lower in that timing than in the run's report, by up to 760 ps, but
none of them failed.

From commit 17c9521 on, the store's write port has a register stage (Hot codec, Use in the hot
unit), so the gather decision ends at flops. The mask is held as one bit per data byte and one
per strobe. Slot strobes come in groups of 16 bytes or more, so synthesis would join the mask
flops of each group and leave one flop to drive 144 pins again. The mask flops are therefore
kept apart in the RTL, and each drives at most eight pins. In ``imc_hot`` the mask pins then have
+2,660.0 ps with wire loads in both timings and +2,686.8 ps without them, with and without the
derate. The inputs of the stage's flops have +985.5 ps or more with the derate and +1,063.1 ps
or more without it, in every timing (``make synth-unit UNIT=hot`` with and without
``SYNTH_DERATE=0``). The whole design has not been synthesized since, so its rows still show the
miss.

**Whole design without the derate** (``make synth SYNTH_DERATE=0``, commit 29c31c2)

The run misses by 336.8 ps on 3,190 of 228,509 endpoints, and its layout estimate meets with
0 ps to spare. Without wire loads only the beat store's mask pins above fail, so the other misses
come from fan-out loads. All but ten failing endpoints start in four places, three of them in the
per-tenant hot paths and one in the memory port's write admission.

.. list-table::
   :header-rows: 1
   :widths: 24 24 10 10 32

   * - Start
     - End
     - Slack
     - Endpoints
     - Through
   * - ``u_hot.u_commit.g_lane[*].u_order.rd_ptr_r``
     - ``u_hot.u_commit.u_burst.ent_state_r``, ``ent_beats_r``, ``ent_addr_r``, ``ent_slot_r``
       and the closed-burst FIFO
     - -336.8 ps
     - 486
     - A tenant's head write into the write entry that its gather opens or extends
   * - ``u_hot.u_rd_sched.g_gen[*].u_gen.cur_line_r``
     - ``u_hot.u_rd_sched.beats_used_r``, ``bursts_r``, ``bursts_used_r``, ``u_gen.next_r``
     - -247.1 ps
     - 1,990
     - A read generator's line position into the beat count and the burst table
   * - ``u_memport.u_limiter.wr_admit_r``
     - Hot burst issue and FIFOs, the read and write slot tables, the DRR beat counts,
       ``u_migrate`` and ``u_xlat`` request state
     - -193.8 ps
     - 546
     - The background limiter's write admission through the issue decision
   * - ``u_hot.u_reqs.info_r``
     - ``u_hot.u_rd_sched.g_gen[*].u_gen.cur_exc_map_r``
     - -150.1 ps
     - 158
     - A request's page information into the exception map of a read generator

The other ten are 8 endpoints from ``u_ingress.g_port[*].u_rsp.u_rd_pick.last_r`` into the read
buffer macros (-17.3 ps), one in a migration job's line decoder (-7.6 ps) and one in the hot
write sequencer (-2.1 ps). The cold parser path that misses in ``imc_migrate`` alone meets here
with +110.0 ps.

**Units without the derate** (``make synth-units SYNTH_DERATE=0``)

``imc_ingress`` misses by 119.3 ps on 59 endpoints from ``i_shared_trk_cap`` into
``u_front.g_port[*].entry_r``. That input is a flop of ``imc_regs`` at the top, where the path has
the whole cycle and meets. ``imc_migrate`` misses by 156.9 ps on 184 endpoints, all of them in the
parsers of its cold codec (``u_cold.g_lane[*].u_dec.u_parser.in_token_r`` to ``window_r``). The
same path meets in ``imc_cold`` alone (+103.6 ps without the derate), and in the whole design of
29c31c2 with and without the derate (+110.0 ps without it in ``make synth SYNTH_DERATE=0``). Both units read the same cold sources, and the difference comes from how
synthesis builds the codec among the migration engine's logic. The scanner endpoint that missed
by 92.1 ps in ``imc_migrate`` on an earlier tree (``u_scan.u_access.rd_stale_r``, then from
``u_scan.cand_word_r``) now meets with +487.8 ps from the registered word select ``rd_word_r``.

Cuts of the timing round
~~~~~~~~~~~~~~~~~~~~~~~~

These cuts were made in the timing round, before the per-tenant hot paths. The figures before a
cut come from ``make synth`` and ``make synth-units`` on the tree at the start of that round, with
and without the derate, and the figures after it from the runs at its end, which the Results
table no longer holds. Each is the worst slack with wire loads at the endpoints named.

.. list-table::
   :header-rows: 1
   :widths: 34 14 14 38

   * - Path
     - Before
     - After
     - Cut
   * - Copy stage select of the cold decompressor (``u_dec.u_copy.b_sel_r`` from ``u_parser.o_chunk``), whole design
     - -6.7 ps, -385.8 ps off
     - +1,170.0 ps, +707.2 ps off
     - The repeat remainder of an offset up to 8 comes from a table instead of eight compare and subtract steps
   * - Parser bytes in hand and window (``u_parser.avail_r``, ``window_r``, ``o_chunk``), ``imc_cold`` and ``imc_migrate``
     - -45.1 ps, -257.9 ps off in ``imc_migrate``
     - +130.0 ps, +103.6 ps off, -20.1 ps off in ``imc_migrate`` (``window_r``)
     - The next window, read position and bytes in hand are worked out for each of the five step sizes from flops, and the chunk register loads its data fields in every cycle a chunk can start
   * - Hot read scheduler, line position into credits and burst table (``u_rd_sched.credit_r``, ``bursts_r``), whole design
     - -67.6 ps off
     - +142.4 ps off
     - The first free burst entry and the free request register are written in every cycle, the credits after an issue are worked out beside the credit check, and each line compares itself with the position
   * - Write sequencer start (``u_wr_seq.cur_buf_r``, ``cur_line_r`` from ``u_wr_seq.u_arb.last_r``), whole design
     - -253.8 ps off
     - +505.5 ps off
     - The round-robin arbiter searches the requests after the last winner and the rest at once, and each slot's start is picked ahead of the choice
   * - Ingress write mask (``u_wdata.wr_mask_r``), whole design
     - -133.5 ps off
     - +1,359.2 ps off
     - Each byte lane compares its index with both ends of the beat instead of two 64-bit decrements
   * - Write commit counts (``u_commit.b_out_r``), whole design
     - -205.9 ps, -262.4 ps off at the start of the round
     - +115.7 ps, -359.6 ps off
     - The counts step by one under the late issue and update decisions instead of adding them

Figures marked "off" are without the derate, and the others with it. The first row is from
``make synth``, the second from ``make synth-unit UNIT=cold`` with the derate and
``make synth-unit UNIT=migrate`` without it before the cut, and from ``make synth-units`` in the
``imc_cold`` rows after it. The read scheduler had missed by 29.6 ps with the derate in an earlier
run of the whole design and met it in the run at the start of that round, so its row compares the
runs without the derate. The fifth and sixth rows are from ``make synth``. The commit row starts
from a run of that round with the decoder and commit attempts below taken back. Without the derate
its path missed by more than at the start of the round. The arbiter (``imc_rr_arb``) is shared by
``imc_hot``, ``imc_ingress``, ``imc_xlat`` and ``imc_migrate``, and its outputs are unchanged for
every request pattern and pointer.

Two more cuts were tried and taken back, because the whole design with the derate missed the
clock on their own paths after them, where it had met before. The line decoder had ORed the word
and the half-word results, with the unused adders given zeros, to take the select flop of its
output off 512 endpoints; its word adders then missed by 37.1 ps in ``u_hot`` (``make synth``). The
write commit had kept each tenant's order in a queue that shifts toward a head in flops, to take
the FIFO read select off its rule decision; its gather and count registers then missed by 87.9 ps.
Both figures are from a run that reached the old time limit of 30 minutes while it wrote its
netlist, so its reports were read by hand.

Earlier cuts
~~~~~~~~~~~~

These cuts were made on earlier trees, and their endpoints are part of the runs above.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Path
     - Cut
   * - ``imc_ingress`` write mask (``wr_mask_r``)
     - The head burst and its first address are registers, loaded as the burst becomes the head
   * - ``imc_hot`` read descriptor (``u_rd_data.head_end_r``)
     - Each beat's line range is worked out as it arrives and stored with its descriptor
   * - ``imc_regs`` counter read (``counter_high_setup_r``)
     - The setup phase keeps the high half and its carry, and the access phase adds them
   * - ``imc_cold`` parser window (``u_parser.o_chunk``)
     - The window is a register, and the parse step only picks between ready windows
   * - ``imc_hot_dec`` second stage (``u_rd_data.u_dec.o_line``)
     - Every word has its own base register, and a 64 B slot goes through the word adders
   * - Dispatch of the ingress trackers (``u_ingress.u_trackers.disp_r``)
     - Both possible next offers are read from the table ahead, and the ready of ``imc_xlat`` only picks one of them
   * - ``imc_alloc`` list counts (``u_alloc.u_lists.count_r``)
     - The list select is a one-hot register, and the selected count is stepped both ways a cycle ahead
   * - ``imc_hot_enc`` first stage (``u_enc.s1_wdelta_r``)
     - Each 64-bit delta is two 32-bit subtracts and the borrow between them

Layout
------

We place and route the block unit by unit with the stock OpenROAD-flow-scripts on ASAP7. The whole
design has about 935,000 cells, and a block past 40,000 cells is laid out at reduced sizes or unit
by unit. ``make pnr`` lays out every unit listed in ``syn/pnr/units.mk``, two at a time with four
threads each, and ``make pnr-unit UNIT=name`` lays out one. Each run synthesizes its unit again at
the size it is laid out at, with the script, libraries and derate of ``make synth``, and the flow
starts from that netlist. The flow's settings are in ``syn/pnr/config.mk`` and the constraints are
``syn/imc.sdc``, the same file as in synthesis. tools/README.rst names the tool that runs the flow.

Flow settings
~~~~~~~~~~~~~

The flow times two corners. WC (SS, 0.63 V, 100 C) also sizes the cells, and BC (FF, 0.77 V,
25 C) is the fast corner for hold. The RAM macros have one Liberty file, which is read at both
corners. A core starts at 45 % utilization, square, with a placement density of 0.6 and a 2 um
halo around each macro. The units have thousands of ports (``imc_memport`` about 5,000), which do
not fit around a core of their area at every second track, so pins take every track of M4 and
M5.

The port delays count from the clock at one register of the unit (Constraints above), so a port path
sees the tree's latency at each corner on both ends. We first gave them a virtual clock that took
the tree's latency, but a virtual clock has one latency for both corners, from the earliest arrival
at BC to the latest at WC (97 to 190 ps in ``imc_memport``). Inputs then needed hold padding at WC
and outputs at BC. ``imc_memport`` took 11,173 hold buffers, half as many as its own cells, and
``imc_ingress`` (157 to 359 ps) could not be padded within the flow's limit on hold buffers. The
register that the delays count from is one leaf of the tree, so the skew between it and the other
registers still counts against each port path.

Sizes laid out
~~~~~~~~~~~~~~

A unit past 40,000 cells is laid out at a reduced size, set by parameters of its top. The
shipped defaults stay as they are, and the RTL is otherwise the unit's own. The cells laid out are
those of the layout run's own synthesis (``make pnr-unit``), and the shipped sizes of the larger
units come from the Results table above.

================ =============== ========================== ========= ======================================
Unit             Shipped size    Parameters                 Cells     Reason
================ =============== ========================== ========= ======================================
``imc_memport``  same            none                       28,009    Under 40,000 cells
``imc_regs``     same            none                       30,895    Under 40,000 cells
``imc_alloc``    same            none                       30,269    Under 40,000 cells
``imc_ingress``  200,017 cells   ``TRACKERS=8 RESERVED=1``  44,208    The trackers are the part that
                                                                      scales. Eight keep one reserved
                                                                      tracker per tenant and four shared
                                                                      ones, so the shared cap paths stay.
                                                                      The port fronts and buffers (68
                                                                      macros) stay whole and are about
                                                                      38,000 cells alone (40,362 with five
                                                                      trackers)
``imc_cold``     230,797 cells   ``LANES=1``                60,280    One compressor and one decompressor
                                                                      lane, the smallest build. The lanes
                                                                      are alike and share only the start
                                                                      inputs
``imc_xlat``     137,213 cells   not laid out                         Its top has no size parameter. Its
                                                                      sets and ways are package constants
                                                                      that set widths across the unit
``imc_hot``      141,605 cells   not laid out                         Its top has no size parameter, and
                                                                      the tenant count is a package
                                                                      constant
``imc_migrate``  380,145 cells   not laid out                         Its top has no size parameter, and it
                                                                      holds a whole ``imc_cold`` of four
                                                                      lanes
================ =============== ========================== ========= ======================================

``LANES`` is a parameter that we added to ``imc_cold`` for this, with the package's four lanes as
its default.

Routed figures
~~~~~~~~~~~~~~

Every run must end with every net routed, no violation in the router's DRC report, and no
negative setup or hold slack at either corner at 3,125 ps, with the minimum and maximum port
delays of ``syn/imc.sdc``. ``syn/pnr/summary.py`` reads the flow's reports of each run and prints
the table below. It fails on a missing report, a missing figure or a line it cannot parse, and on
a run that misses any of these checks. Slacks are in ps after extraction of the routed wires.
Cells and area leave out fill and tap cells. The wall clock covers synthesis and layout, on a
machine of 8 cores shared with other work.

The row of ``imc_alloc`` comes from ``make pnr-unit UNIT=alloc`` on commit bebb1d1 (303 s, at
load averages of 21 to 6). The row of ``imc_regs`` comes from one run of ``make pnr
PNR_UNITS="alloc regs" PNR_PARALLEL=1`` on commit e955fa9 (606 s for both units, at load averages
of 0.5 to 10). Those of
``imc_ingress`` and ``imc_cold`` come from ``make pnr-unit`` on the tree before it, which holds the
same sources of both units, the same package, configuration and constraints (load averages of 1
to 36). The row of ``imc_memport`` comes from ``make pnr-unit UNIT=memport`` on commit 29c31c2
(395 s, at load averages of 11 to 21).

=============== ======= ======== ===== ======== ======= ======== ======= ===== ======== ======= ====================================
Unit            Cells   Area     Util  WC setup WC hold BC setup BC hold DRC   Unrouted Minutes Measured by
                        um2      %
=============== ======= ======== ===== ======== ======= ======== ======= ===== ======== ======= ====================================
``imc_memport`` 34,744  4,387    51.3  +265.0   +2.0    +636.5   +2.4    0     0        7       ``make pnr-unit UNIT=memport``
``imc_regs``    33,451  4,477    47.8  +463.9   +26.5   +738.8   +14.8   0     0        5       ``make pnr PNR_UNITS="alloc regs"``
``imc_alloc``   34,409  4,805    48.9  +629.4   +6.9    +833.3   +3.7    0     0        5       ``make pnr-unit UNIT=alloc``
``imc_ingress`` 59,203  22,760   47.5  +637.7   +13.7   +800.4   +6.5    0     0        11      ``make pnr-unit UNIT=ingress``
``imc_cold``    not met                                                  620   unknown  8       ``make pnr-unit UNIT=cold``
=============== ======= ======== ===== ======== ======= ======== ======= ===== ======== ======= ====================================

On an earlier tree ``make pnr`` ran all five units in one call, two at a time, in 997 s (about
17 minutes), and failed on ``imc_cold`` alone. It has not been run in one call on the final tree.

Every unit but ``imc_cold`` met every check. Hold repair added 326 buffers in ``imc_alloc`` and
318 in ``imc_regs``, whose clock trees have 5.3 ps and 5.8 ps of skew, 493 in ``imc_memport``,
whose tree has 65.8 ps of skew, and 1,902 in
``imc_ingress``, whose tree has 282 ps of skew among its 68 macros. The cells column counts these
buffers and those of the other repairs. The area of ``imc_ingress`` includes its macros.

``imc_cold`` has not closed in three runs. The first two met setup and hold after global
routing, and both left DRC violations on M4 in detailed routing, so the flow stopped with
unrouted nets and wrote no final report. In the first, with the flow's own macro placement, 478 violations stayed
at the pins of two macros that the placer had put 2.6 um apart, mirrored so that their pins
faced each other (16 minutes). In the second we placed the 14 macros in columns with their pins
behind channels of 6 um, and 1,319 violations stayed, almost all at the pins of one column of
``fakeregfile_128x64`` (19 minutes). The configuration is back at the first attempt's settings.
The third run, with the first attempt's settings on the tree before this one, completed
detailed routing with 620 violations left after five rounds, on M4 and M5 (270 metal spacing, 148
end-of-line spacing, 106 end-of-line keep-out, 51 corner spacing, 22 cut spacing and 23 shorts).
The flow went on through fill and stopped in the final report, whose extraction refused 25 nets
that touch another net's metal, so no slack or count of unrouted nets was written. The 2 um halo
that the platform's macros get here is far below the platform's own 10 um, and a wider halo is
the next thing to try.

Each run leaves its routed netlist at ``build/pnr/<unit>/final.v``, a copy of the flow's
``results/asap7/imc_<unit>/base/6_final.v``. The equivalence check must elaborate the RTL with
the parameters of the table in Sizes laid out. The figures of each run are in
``reports/asap7/imc_<unit>/base/6_signoff.rpt``, written by a hook at the end of the flow
(``syn/pnr/signoff.tcl``).

What was not run
----------------

Synthesis does not time hold, so the minimum delays and the hold uncertainty are checked only in
layout, unit by unit (Layout above). The layout of ``imc_xlat``, ``imc_hot``, ``imc_migrate``
and of the whole block has not been run, nor has any netlist simulation with timing.

``make synth-units`` was not run in one call on the final tree. Its steps ran one unit at a time
on the commits named in the Results table. Only the runs of ``imc_hot`` timed their written
netlist again, because the other rows predate that step. ``make synth`` has not been run since
the write stage of the hot beat store, so the whole design's figures, and its with-wire figure
at the store's mask pins, which rests on the script named under Failing paths, are those of
commit 29c31c2.

Checks after synthesis and layout
---------------------------------

Three checks follow synthesis and layout. Each unit's netlist is proved equal to its RTL, the
synthesized whole design runs top-level tests in the simulator, and the same netlist is started
from unknown state to show that reset makes every control output known. None of them runs in CI.
The targets are in ``tools/gate.mk`` and ``tools/equiv.mk``, and tools/README.rst names the
tool behind each one.

Equivalence
~~~~~~~~~~~

``make equiv UNIT=name NETLIST=path`` proves a netlist equal to the RTL of ``imc_<name>``
(``UNIT=top`` for ``imc_top``). ``PARAMS="NAME=VALUE ..."`` sets the unit's top parameters for a
netlist built at reduced size, ``STAGES=dir`` names the inner stages of the synthesis run that
wrote the netlist, and ``EQ_NAME`` names the run folder, ``build/eq/<EQ_NAME>/`` (the unit by
default). ``make pnr`` can call the same target for each routed netlist.

The reference is built from the unit's file list with the same parameters. The macros are
compared at their pins: their models are read for the ports only, and their Liberty files define
them as cells without a function in both designs. The netlist is copied into the run folder, and
tap, fill and decap cells are left out of the copy because they have no pins. Synthesis stages
are hints only, so the proof does not trust them. Without readable stages the proof of
``imc_hot`` had not finished after ten minutes, and with them it took 214 s on commit 29c31c2.

The job states what the proof claims:

* Registers are matched by function, not one to one, so moved or merged registers are allowed.
* Every power-up state of the netlist must behave like some power-up state of the RTL, so the
  proof covers the reset sequence too, whatever state the netlist starts in.
* Where the reference holds an x, the netlist may give any value. The reference's findings list
  these places (x constants, indexes past the end of a vector, reads of memory words), and the
  job then takes such an x as a don't-care. Every unit below had at least one such finding.
* ``i_clk`` is the only clock, so the tool's check of pulses and clock crossings has nothing to
  add.

Only a proof passes. A difference (exit 1), no answer within ``EQ_WALL`` seconds (3,600 by
default, exit 2), a refused input or a crash fails the target, and ``result.txt`` in the run
folder keeps the verdict line. We checked that the target fails: ``imc_memport``'s netlist with one
AND2 cell replaced by an OR2 ended as not equivalent.

``make equiv-synth UNIT=name [PARAMS=...]`` synthesizes a unit for the proof, with the
libraries, constraints, cells kept out, register polarity, memory limit and derate of ``make
synth-unit``, and writes the stages beside the netlist in ``build/eq/synth/<name>/``.
``make equiv-units`` does both steps for every unit at shipped size.

Gate-level test
~~~~~~~~~~~~~~~

``make gate-test`` runs top-level tests on the netlist of ``make synth``
(``build/syn/imc_top/imc_top.v``, or ``GATE_NETLIST``) with the macro models of ``rtl/macros.f``
and the platform's RVT cell models, without their timing checks. ``GATE_TESTS`` picks the tests
as ``name:seed``. Every flop of the cell models and every macro word starts at x, unless
``name:seed:random`` starts the netlist from random two-state values, or ``GATE_INIT=known``
starts every cell flop at a random value (by ``SEED``) and every macro word at 0. The testbench is
the top-level one, and the runner checks the DRAM image after each test as in ``make test``. ``dv/gate/files.f`` is ``dv/tb/files.f`` without the RTL and without the
bound checkers of ``formal/sva``, which bind to RTL modules that the flat netlist no longer has.
No other part of the testbench names an instance inside the design.

We run two tests by default:

=============== ===============================================================================
Test            What it covers on the netlist
=============== ===============================================================================
``partition``   Random reads and writes of HOT pages on three ports, 20 % of the writes with
                partial strobes (read-modify-write), bursts outside the partitions and a
                disabled tenant, and the error counters read over APB
``cold_read``   Four pages demoted by an epoch, a single-line read of a COLD page answered from
                the decompressed block, a whole-page COLD read, both promotions, and the
                counters read over APB
=============== ===============================================================================

Reset from x
~~~~~~~~~~~~

``make gate-reset`` starts the same netlist with every flop and every macro word at x. The
testbench ``dv/gate/tb_gate_reset.sv`` drives only the clock and the reset and holds every other
input at 0. Reset is held for 20 cycles, as at the start of every top-level test. From the
falling edge of the last reset cycle through 2,000 cycles after it, the testbench checks at every
falling edge that these outputs are known, and fails on the first x of each:

* ``o_s_awready``, ``o_s_wready``, ``o_s_bvalid``, ``o_s_arready`` and ``o_s_rvalid`` of all
  four tenant ports,
* ``o_m_awvalid``, ``o_m_wvalid``, ``o_m_bready``, ``o_m_arvalid`` and ``o_m_rready``,
* ``o_pready``, ``o_pslverr`` and ``o_irq``.

The target first runs the RTL through the same testbench with the reset never asserted, and
requires that run to fail, so that a check which cannot see an x does not pass.

Results
~~~~~~~

The equivalence runs below had four threads each, on a machine of 8 cores shared with other
work, so the wall clocks are long by an unknown factor. The load average was 0.5 to 40 in the
runs on commits e955fa9, bebb1d1 and 29c31c2, and 7 to 36 in those of the tree before them.

Every netlist in the first table was written by ``make equiv-synth UNIT=name SYNTH_THREADS=4`` at
shipped size and proved with ``make equiv UNIT=name NETLIST=build/eq/synth/<name>/imc_<name>.v
STAGES=build/eq/synth/<name>/stages``. The rows of ``imc_memport`` and ``imc_hot`` were run on
commit 29c31c2, the row of ``imc_alloc`` on commit bebb1d1, and
those of ``imc_regs``, ``imc_xlat`` and ``imc_migrate`` on commit e955fa9, whose sources of these
three units are the same. The rows of ``imc_ingress`` and ``imc_cold`` were run on the
tree before the last changes of the translation cache, registers, migration engine and allocator.
The sources of these two units, the package and shared RTL they read, the constraints and the
flow scripts are the same on all three trees. Between e955fa9 and 29c31c2 the package changed
only the memory port's requester numbers, which the other units name in comments alone. Macros
are boxes compared at their pins. The wall clock covers the reference, the job and the proof.

============== ======== ====== ==================== ========== ======================================
Unit           Cells    Macros Result               Wall clock Measured by
============== ======== ====== ==================== ========== ======================================
imc_alloc      30,264   0      equivalent           49 s       ``make equiv``
imc_regs       30,901   0      equivalent           18 s       ``make equiv``
imc_xlat       137,069  4      equivalent           513 s      ``make equiv``
imc_migrate    380,020  136    equivalent           376 s      ``make equiv``
imc_ingress    199,880  68     equivalent           528 s      ``make equiv``
imc_cold       230,004  56     equivalent           458 s      ``make equiv``
imc_memport    27,915   0      equivalent           63 s       ``make equiv``
imc_hot        141,097  25     equivalent           214 s      ``make equiv``
============== ======== ====== ==================== ========== ======================================

The proof of ``imc_migrate`` took the most memory, about 10.6 GB, and those of ``imc_cold`` and
``imc_ingress`` 6.9 GB and 5.8 GB.

The routed netlists are the ``final.v`` of each unit's layout run in the Routed figures table,
proved with ``make equiv UNIT=name NETLIST=build/pnr/<name>/final.v EQ_NAME=<name>_routed``. The
routed ``imc_memport`` (commit 29c31c2), ``imc_alloc`` (commit bebb1d1) and ``imc_regs`` (commit
e955fa9) were proved with the
stages of their shipped-size proof above (``STAGES=build/eq/synth/<name>/stages``), which are
only hints. The routed ``imc_ingress`` is built with ``TRACKERS=8 RESERVED=1``, so the same
``PARAMS`` elaborate its reference, and it was proved without stages.

============== ================= ==================== ========== =======================================
Unit           Size              Result               Wall clock Measured by
============== ================= ==================== ========== =======================================
imc_alloc      shipped           equivalent           22 s       ``make equiv UNIT=alloc NETLIST=...``
imc_regs       shipped           equivalent           58 s       ``make equiv UNIT=regs NETLIST=...``
imc_ingress    TRACKERS=8,       equivalent           119 s      ``make equiv UNIT=ingress
               RESERVED=1                                        PARAMS="TRACKERS=8 RESERVED=1" ...``
imc_memport    shipped           equivalent           114 s      ``make equiv UNIT=memport NETLIST=...``
============== ================= ==================== ========== =======================================

The gate-level tests and the reset from x below ran on commit 29c31c2 with the netlist of ``make
synth`` on that tree (935,189 cells, 233 macros), each from its own folder (``GATE_OUT``) beside
the other work on the machine. In the RTL (``make test-top`` with the same two tests) ``partition``
runs 61,777 cycles and ``cold_read`` 17,051, with 125 memory reads and 134 writes.

=========================== ==== ======= ================= =========== =====================================
Test                        Seed Cycles  Result            Wall clock  Measured by
=========================== ==== ======= ================= =========== =====================================
``partition``               1    61,777  passed            12 min 47 s ``make gate-test``
``cold_read``               1    67,229  failed            12 min 58 s ``make gate-test``
``cold_read``, known start  1    17,051  passed            1 min 46 s  ``make gate-test GATE_INIT=known``
reset from x                none 2,020   passed            46 s        ``make gate-reset``
=========================== ==== ======= ================= =========== =====================================

``partition`` ran the same number of cycles on the netlist as on the RTL, and its DRAM image
checked clean (256 pages, 64 of them HOT). ``cold_read`` failed on the netlist started from x, as
on the trees before. CNT_DEMOTIONS of tenant 0 was still 0 after 60,000 cycles where 4 were
expected, and fewer memory reads reached the DRAM model than in the whole RTL test (96 against
125). Started from known values instead (every cell flop random by ``SEED`` 1 and every macro word
0), the same netlist passed ``cold_read`` in 17,051 cycles with 125 memory reads and 134 writes,
exactly as the RTL, and its DRAM image checked clean. The reset from x passed, and the RTL run
without reset that must fail first failed with 9 outputs unknown.

On an earlier tree the equivalence proofs of ``imc_migrate``, ``imc_cold`` and ``imc_regs``
showed that the netlist does what the RTL does from any start, so the failure from x comes from
an x that the cell models carry where the RTL's conditions drop it. A run from x with a watcher on
the block's outputs (not committed) saw no x on the memory port or the tenant ports then. The
first x was on ``o_prdata`` with ``o_pready`` high, while the test polls the demotion count. The
testbench keeps read data in two-state variables, so the count reads as 0 and the test waits until
its limit. Which flop holds the x is not found, and the watcher was not run on the final tree.
``cold_read`` from x stays a known issue in the README, because a start from x is the check that
sign-off asks for.

On an earlier tree (2936e11), ``smoke`` (seed 1) also passed on the netlist of ``make synth``
started from x, in 7,513 cycles as in the RTL, with its DRAM image checked clean (``make
gate-test GATE_TESTS=smoke:1``, 172 s). That run checked the gate-level file list after new
test packages joined the testbench.

What was not run
~~~~~~~~~~~~~~~~

* The whole design as one equivalence proof (about 935,000 cells). The units were proved one by
  one, and the glue of ``imc_top`` between them is not proved.
* Equivalence of a routed ``imc_cold`` (``LANES=1``), because its layout does not close, and of
  its synthesized netlist at that size on the final tree. ``imc_hot``, ``imc_xlat`` and
  ``imc_migrate`` are not in the layout flow's list of units, so they have no routed netlist.
* A gate-level run of the routed netlists, and any run with timing (SDF).
* The gate-level tests other than ``partition``, ``cold_read`` and ``smoke``.
* ``make equiv-units`` from start to end. Its steps ran one by one as described under Results.
