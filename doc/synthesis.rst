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
in any of the four ends with an error, after all files are written. In the runs of the
Results table the whole design took 122 s of CPU time at a peak of 3.3 GB, and the largest unit
(``imc_migrate``) 28 s (``make synth`` and ``make synth-units``).

Each summary shows four views of timing:

* The synthesis run's own report times its netlist with an ideal clock, wire loads estimated
  from fan-out and no repair.
* The written netlist is timed again with the same wire model. This timing sees loads that the
  run's own report can leave out, as in ``imc_cold`` (Failing paths).
* Both netlists are timed without wire loads, which shows what the logic depth alone costs. In
  every run of the Results table the two agree within 0.1 ps at every endpoint. A path that fails
  here has too many levels of logic for one cycle, and only the RTL can fix it, unless the miss
  comes from a small cell that drives the pins of many cells or macros. Their capacitance still
  counts here, and layout is expected to buffer such a net.
* The layout estimate of synthesis adds wires, a clock tree and the buffering and sizing that
  layout is expected to do. It also lets input paths start later by the depth of the clock tree.

The summary's worst slack and failing endpoints take every endpoint at its lowest slack over the
first three views, and these figures pass or fail a run. The layout estimate passes or fails
nothing. In ``imc_memport`` it misses by 8 ps, while the routed unit meets with +246.4 ps at WC
(Layout).

Synthesis builds each path just fast enough for its layout estimate and spends the rest on area. Its
netlist still has high fan-out nets driven by small cells, which layout is expected to buffer and
size, and most of the gap between the figures with and without wires comes from them. Which paths
are left that close to the clock changes from run to run, and a small change in one unit can move
paths of another by a hundred ps or more. We therefore build every path between registers as if
it were 10% longer (``SYNTH_DERATE``), which leaves room for the wire loads of the unbuffered
netlist. The clock and the constraints stay as they are, and the netlist is still timed against
3,125 ps. With the derate the whole design meets the clock with +52.2 ps in both timings, and
without it misses by 427.7 ps (``make synth`` and ``make synth SYNTH_DERATE=0``). The derate costs
0.13% of the area (214,499.1 um2 against 214,226.0 um2).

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
``imc_regs`` at the top. Input paths that miss in a unit alone are listed under Failing paths,
with their slack in the whole design.

Results
-------

The rows of ``imc_hot``, ``imc_xlat``, ``imc_ingress`` and ``imc_top`` were run on the final tree,
and the others on commit 54639c6, whose RTL of those units is that of the final tree. ``make
synth`` ran with ``SYNTH_THREADS=3``, both with and without the derate, and the units with
``SYNTH_THREADS=2`` (``make synth-unit UNIT=name`` for the three units of the final tree, ``make
synth-units`` for the others). The same inputs give the same netlist at any number of threads. The rows
marked "off" come from the same targets with ``SYNTH_DERATE=0 SYNTH_OUT=build/syn-noderate``, and
the others from the default derate of 10%. "Run's report" gives the worst slack and the number of
failing endpoints in the synthesis run's own report, "Timed again" the same for the written
netlist timed again with wire loads, and "Without wires" the same for both netlists without wire
loads, which agree. Every run gave eight warnings, four in each timing, all of them the note that
the port delays take the ideal clock edge at their reference pin (Constraints above).

=========== ====== ========= ========= ====== ============== ============== ============= ======== ===============================================
Top         Derate Cells     Registers Macros Run's report   Timed again    Without wires Layout   Measured by
                                                                                          estimate
=========== ====== ========= ========= ====== ============== ============== ============= ======== ===============================================
imc_alloc   10%    30,002    6,978     0      +251.4 ps, 0   +251.4 ps, 0   +461.4 ps, 0  +4 ps    ``make synth-units``
imc_alloc   off    30,069    6,978     0      +97.8 ps, 0    +97.8 ps, 0    +384.6 ps, 0  +75 ps   ``make synth-units SYNTH_DERATE=0``
imc_memport 10%    28,509    5,919     0      +308.6 ps, 0   +255.5 ps, 0   +404.6 ps, 0  -8 ps    ``make synth-units``
imc_memport off    27,441    5,919     0      -33.5 ps, 13   -87.3 ps, 95   +194.7 ps, 0  +31 ps   ``make synth-units SYNTH_DERATE=0``
imc_regs    10%    30,895    6,804     0      +440.1 ps, 0   +237.4 ps, 0   +528.5 ps, 0  +29 ps   ``make synth-units``
imc_regs    off    33,033    6,804     0      +246.6 ps, 0   +157.4 ps, 0   +510.7 ps, 0  +38 ps   ``make synth-units SYNTH_DERATE=0``
imc_hot     10%    234,912   47,348    25     +190.1 ps, 0   +190.1 ps, 0   +700.4 ps, 0  +79 ps   ``make synth-unit UNIT=hot``
imc_hot     off    234,107   47,348    25     -35.4 ps, 3    -35.4 ps, 3    +464.3 ps, 0  +23 ps   ``make synth-unit UNIT=hot SYNTH_DERATE=0``
imc_xlat    10%    136,922   34,882    4      +238.3 ps, 0   +201.9 ps, 0   +476.3 ps, 0  +22 ps   ``make synth-unit UNIT=xlat``
imc_xlat    off    136,578   34,882    4      +44.0 ps, 0    -28.9 ps, 17   +348.2 ps, 0  +7 ps    ``make synth-unit UNIT=xlat SYNTH_DERATE=0``
imc_cold    10%    230,797   50,716    56     +130.0 ps, 0   -64.3 ps, 89   +795.1 ps, 0  +12 ps   ``make synth-units``
imc_cold    off    230,928   50,716    56     +103.6 ps, 0   +103.6 ps, 0   +647.3 ps, 0  +69 ps   ``make synth-units SYNTH_DERATE=0``
imc_ingress 10%    199,774   28,317    68     +139.1 ps, 0   +139.1 ps, 0   +483.8 ps, 0  +32 ps   ``make synth-unit UNIT=ingress``
imc_ingress off    199,730   28,317    68     -268.8 ps, 161 -268.8 ps, 161 +450.2 ps, 0  +9 ps    ``make synth-unit UNIT=ingress SYNTH_DERATE=0``
imc_migrate 10%    382,469   87,038    136    +109.4 ps, 0   +109.4 ps, 0   +665.5 ps, 0  +134 ps  ``make synth-units``
imc_migrate off    382,712   87,038    136    -150.9 ps, 178 -152.5 ps, 178 +461.1 ps, 0  +88 ps   ``make synth-units SYNTH_DERATE=0``
imc_top     10%    1,033,447 213,849   233    +53.9 ps, 0    +52.2 ps, 0    +515.5 ps, 0  +92 ps   ``make synth``
imc_top     off    1,031,952 213,849   233    -427.7 ps,     -427.7 ps,     +197.4 ps, 0  +11 ps   ``make synth SYNTH_DERATE=0``
                                              4,190          6,503
=========== ====== ========= ========= ====== ============== ============== ============= ======== ===============================================

The whole design holds ``imc_cold`` inside ``imc_migrate``, so the cold codec appears in three
rows. The macros are 16 ``fakeregfile_128x64`` with 9 ``fakeregfile_64x64`` in ``imc_hot``,
``fakeregfile_64x64`` in ``imc_ingress``, ``fakeram7_256x256`` in ``imc_xlat``, 24
``fakeregfile_128x64`` with 32 ``fakeregfile_64x64`` in ``imc_cold``, and 80 more
``fakeregfile_128x64`` in ``imc_migrate`` besides its ``imc_cold``. The whole design holds all of
them (233).

Failing paths
-------------

With the derate every top meets the clock in both timings, with and without wire loads, except
``imc_cold`` alone, whose written netlist misses when it is timed again. Without the derate the
whole design and five units miss, all of them with wire loads only. The first two paths below
used to fail and now meet.

**Write stage of the hot beat store**

The beat store of the hot write gather (``u_hot.u_commit.u_burst.u_beats``, nine
``fakeregfile_64x64``) used to be written in the cycle of the offer. The lane register selected
the tenant's gather state, which decided whether the offer merged into the beat just written, and
that decision reached all 576 write mask pins in the same cycle through small cells that each
drove 144 pins.

The store's write port now has a register stage (Hot codec, Use in the hot unit), so the gather
decision ends at flops. The mask is held as one bit per data byte and one per strobe. Slot strobes
come in groups of 16 bytes or more, so synthesis would join the mask flops of each group and leave
one flop to drive 144 pins again. The mask flops are therefore kept apart in the RTL, and each
drives at most eight pins. In the whole design the pins of the store's macros have +1,673.6 ps or
more in the written netlist timed again and +1,954.1 ps without wire loads (``make synth``), and
+1,680.3 ps without the derate.

**Head registers of the commit queues**

Each tenant's lines wait for the write rules in a commit order queue. While the rules read each
queue through its read pointer, the queue read, the 8:1 select of the line metadata, the head
rules and the slot-indexed request state ran in series ahead of the decision that fans out into
the write burst entries, and the whole design missed there by 515.1 ps on 1,974 endpoints
(``make synth`` on commit 6b85fde).

Each tenant's oldest line now sits in a head register with its metadata (Hot codec, Use in the hot
unit), so the write rules start from flops. An open gather also copies its fields into its write
burst entry in every cycle, so the close of a gather only moves the entry's state. The paths from
the head registers (``u_hot.u_commit.lane_head_r``) into the write burst entries have +65.6 ps or
more with the derate (``make synth``). Without the derate 62 endpoints of ``u_burst`` miss from
them, by up to 171.5 ps (see below).

**Whole design without the derate** (``make synth SYNTH_DERATE=0``)

The written netlist timed again misses by 427.7 ps on 6,503 of 243,423 endpoints, and the run's
own report gives the same worst slack on 4,190. Without wire loads the design meets with
+197.4 ps, and the layout estimate with +11 ps, so every miss comes from the loads of nets that
layout is expected to buffer. The failing endpoints lie in five units, and the groups below hold
most of them (the rest miss by less than 90 ps). The memory port's read admission flop and the
read paths of the translation cache's tags miss here although their RTL is that of commit
54639c6, where they met or missed by at most 55.0 ps. The hot read generators' paths into the
burst table were the largest group there too.

.. list-table::
   :header-rows: 1
   :widths: 38 42 10 10

   * - Start
     - End
     - Slack
     - Endpoints
   * - ``u_memport.u_limiter.rd_admit_r``
     - ``u_migrate.g_job[*].u_job.u_load.beats_out_r``
     - -427.7 ps
     - 16
   * - ``u_memport.u_limiter.rd_admit_r``
     - ``u_memport.u_rd_route.slot_r``
     - -281.1 ps
     - 960
   * - ``u_memport.u_limiter.rd_admit_r``
     - ``u_memport.u_rd_pool.busy_r``
     - -277.5 ps
     - 64
   * - ``u_memport.u_limiter.rd_admit_r``
     - ``u_xlat.u_mshr.state_r``
     - -270.8 ps
     - 22
   * - ``u_hot.u_rd_sched.g_gen[*].u_gen.cur_line_r``
     - ``u_hot.u_rd_sched.beats_used_r``
     - -244.9 ps
     - 19
   * - ``u_hot.u_rd_sched.g_gen[*].u_gen.cur_line_r``
     - ``u_hot.u_rd_sched.bursts_r``
     - -197.5 ps
     - 2,048
   * - ``u_hot.u_commit.lane_head_r``
     - ``u_hot.u_commit.u_burst`` (counts, beats, state)
     - -171.5 ps
     - 62
   * - ``u_ingress.g_port[*].u_rsp.u_rd_pick.last_r``
     - read buffer macros ``u_ingress.u_bufs``
     - -154.9 ps
     - 56
   * - ``u_migrate.g_job[*].u_job.u_load.u_dec.s1_halves_r``
     - ``u_migrate.g_job[*].u_job.u_load.u_dec.o_line``
     - -149.1 ps
     - 15
   * - ``u_hot.u_rd_sched.g_gen[*].u_gen.cur_line_r``
     - ``u_hot.u_rd_sched.g_gen[*].u_gen.next_r``
     - -110.0 ps
     - 127
   * - ``u_migrate.u_cold.g_lane[*].u_dec.u_parser.in_token_r``
     - ``u_migrate.u_cold.g_lane[*].u_dec.u_parser.window_r``
     - -97.9 ps
     - 128
   * - ``u_hot.u_commit.lane_head_r``
     - ``u_hot.u_commit.lane_head_r``
     - -96.5 ps
     - 269
   * - ``u_xlat.s1_r``
     - ``u_xlat.u_tags.tag_r`` and ``valid_r``
     - -91.1 ps
     - 2,185

**imc_cold alone with the derate** (``make synth-units``)

The run's own report gives +130.0 ps, but the written netlist timed again misses by 64.3 ps on 89
endpoints. All of them start at the copy stage's position ``g_lane[3].u_dec.u_copy.b_pos_r`` of
the fourth decompressor lane, and 88 end in the parser window ``g_lane[3].u_dec.u_parser.window_r``
of the same lane and one in the copy stage select ``u_copy.b_sel_r`` (-9.5 ps). The run's own
report times ``window_r[10]`` from another start, with +214.2 ps. The start flop drives 124 loads,
and the path passes nets of up to 487 loads, which layout is expected to buffer. Without wire
loads the unit meets with +795.1 ps. The same RTL meets with the derate in ``imc_migrate``
(+109.4 ps) and in the whole design (+150.1 ps or more at the parser windows).

**Units without the derate** (``make synth-units SYNTH_DERATE=0``)

When a unit is built alone its inputs get the budget of Constraints above, so an input path that
misses here can meet at the top, where it starts at a flop of another unit. The last column gives
the worst slack at the same endpoints in ``make synth SYNTH_DERATE=0``.

.. list-table::
   :header-rows: 1
   :widths: 14 18 48 20

   * - Unit
     - Timed again (run's report)
     - Failing endpoints
     - Whole design
   * - ``imc_memport``
     - -87.3 ps on 95 (-33.5 ps on 13)
     - 85 from ``i_wr`` into the write slot table ``u_wr_path.slot_r``, and 10 from ``i_rd`` into
       ``u_rd_route.slot_r`` and ``u_rd_pool.busy_r`` (-10.2 ps)
     - +103.6 ps at ``u_wr_path.slot_r``. The read slot table and pool miss there from
       ``wr_admit_r`` (above)
   * - ``imc_hot``
     - -35.4 ps on 3 (the same)
     - From a read generator's line position ``u_rd_sched.g_gen[*].u_gen.cur_line_r`` into the
       burst table ``u_rd_sched.bursts_r`` (one) and ``u_rd_sched.beats_used_r`` (two)
     - -197.5 ps and -244.9 ps (above)
   * - ``imc_xlat``
     - -28.9 ps on 17 (+44.0 ps, none)
     - All from the first lookup stage ``s1_r`` into the dirty bits ``u_tags.dirty_r``
     - +205.0 ps
   * - ``imc_ingress``
     - -268.8 ps on 161 (the same)
     - All from ``i_shared_trk_cap`` into ``u_front.g_port[*].entry_r``. That input is a flop of
       ``imc_regs`` at the top
     - -26.7 ps
   * - ``imc_migrate``
     - -152.5 ps on 178 (-150.9 ps on 178)
     - All in the parsers of its cold codec, from ``u_cold.g_lane[*].u_dec.u_parser.in_token_r``
       to ``window_r``
     - -38.1 ps on 65 (above)

The parser path of ``imc_migrate`` meets in ``imc_cold`` alone (+103.6 ps without the derate). Both
units read the same cold sources, and the difference comes from how synthesis builds the codec
among the migration engine's logic.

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
design has about 972,000 cells, and a block past 40,000 cells is laid out at reduced sizes or unit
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
``imc_memport``  same            none                       28,509    Under 40,000 cells
``imc_regs``     same            none                       30,895    Under 40,000 cells
``imc_alloc``    same            none                       30,002    Under 40,000 cells
``imc_ingress``  199,774 cells   ``TRACKERS=8 RESERVED=1``  42,755    The trackers are the part that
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
``imc_xlat``     136,922 cells   not laid out                         Its top has no size parameter. Its
                                                                      sets and ways are package constants
                                                                      that set widths across the unit
``imc_hot``      234,912 cells   not laid out                         Its top has no size parameter, and
                                                                      the tenant count is a package
                                                                      constant
``imc_migrate``  382,469 cells   not laid out                         Its top has no size parameter, and it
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

The rows of ``imc_memport`` and ``imc_alloc`` come from one run of ``make pnr PNR_UNITS="memport
alloc" PNR_CORES=2`` on commit 6b85fde, whose RTL of both units, package, constraints and layout
settings are those of the final tree. The two units were laid out at once with two threads each,
in 261 s (``imc_memport``) and 266 s (``imc_alloc``). The row of ``imc_regs`` comes from one run
of ``make pnr PNR_UNITS="alloc regs" PNR_PARALLEL=1`` on commit e955fa9 (606 s for both units, at
load averages of 0.5 to 10), and that of ``imc_cold`` from ``make pnr-unit`` on the tree before it
(load averages of 1 to 36). The sources of these units are the same on the final tree, and the
package changed since only in parts that they do not use. The row of ``imc_ingress`` comes from
``make pnr PNR_UNITS="ingress" PNR_CORES=2`` on the final tree, whose ingress now offers dispatches
only to tenants with room in the translation cache (446 s, beside two whole-design synthesis runs).

=============== ======= ======== ===== ======== ======= ======== ======= ===== ======== ======= ======================================
Unit            Cells   Area     Util  WC setup WC hold BC setup BC hold DRC   Unrouted Minutes Measured by
                        um2      %
=============== ======= ======== ===== ======== ======= ======== ======= ===== ======== ======= ======================================
``imc_memport`` 35,751  4,496    51.9  +246.4   +7.0    +622.9   +3.8    0     0        4       ``make pnr PNR_UNITS="memport alloc"``
``imc_regs``    33,451  4,477    47.8  +463.9   +26.5   +738.8   +14.8   0     0        5       ``make pnr PNR_UNITS="alloc regs"``
``imc_alloc``   34,195  4,796    49.0  +557.9   +16.2   +810.7   +5.9    0     0        4       ``make pnr PNR_UNITS="memport alloc"``
``imc_ingress`` 57,928  22,755   47.7  +696.7   +21.3   +852.1   +11.0   0     0        7       ``make pnr PNR_UNITS="ingress"``
``imc_cold``    not met                                                  620   unknown  8       ``make pnr-unit UNIT=cold``
=============== ======= ======== ===== ======== ======= ======== ======= ===== ======== ======= ======================================

On an earlier tree ``make pnr`` ran all five units in one call, two at a time, in 997 s (about
17 minutes), and failed on ``imc_cold`` alone. It has not been run in one call on the final tree.

Every unit but ``imc_cold`` met every check. Hold repair added 1,100 buffers in ``imc_memport``,
322 in ``imc_alloc``, 318 in ``imc_regs``, whose clock tree has 5.8 ps of skew, and 2,768 in
``imc_ingress`` (663 after the clock tree and 2,105 after global routing), whose tree has 301 ps
of skew among its 68 macros. The cells column counts these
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

``make pnr`` has not been run in one call on the final tree. ``imc_ingress`` was laid out on the
final tree, ``imc_memport`` and ``imc_alloc`` on commit 6b85fde, and ``imc_regs`` and ``imc_cold``
on the earlier trees named under Routed figures, whose sources of these units are those of the
final tree.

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
``imc_hot`` did not finish within ten minutes on an earlier tree, and with them it takes 176 s
(Results below).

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

The proofs ran with two threads each, on a machine of 8 cores shared with other work (on the
final tree beside CI and two other proofs), so the wall clocks are long by an unknown factor. Each
wall clock is the one that ``result.txt`` records.

Every netlist in the first table was written by ``make equiv-synth`` at shipped size and proved
with the stages of that run. ``make equiv-units EQ_THREADS=2`` ran on commit 6b85fde, whose RTL of
``imc_alloc``, ``imc_memport``, ``imc_regs`` and ``imc_cold`` is that of the final tree.
``imc_migrate`` was proved on commit 54639c6, and ``imc_hot``, ``imc_xlat`` and ``imc_ingress`` on
the final tree (``make equiv-synth UNIT=name`` and then ``make equiv UNIT=name
NETLIST=build/eq/synth/<name>/imc_<name>.v STAGES=build/eq/synth/<name>/stages``). Macros are
boxes compared at their pins.

============== ======== ====== =========== ========== ======= =========================================
Unit           Cells    Macros Result      Wall clock Commit  Measured by
============== ======== ====== =========== ========== ======= =========================================
imc_alloc      30,145   0      equivalent  6 s        6b85fde ``make equiv-units EQ_THREADS=2``
imc_memport    28,384   0      equivalent  6 s        6b85fde ``make equiv-units EQ_THREADS=2``
imc_regs       30,901   0      equivalent  6 s        6b85fde ``make equiv-units EQ_THREADS=2``
imc_xlat       136,627  4      equivalent  536 s      final   ``make equiv-synth``, ``make equiv``
imc_cold       230,004  56     equivalent  56 s       6b85fde ``make equiv-units EQ_THREADS=2``
imc_ingress    200,558  68     equivalent  356 s      final   ``make equiv-synth``, ``make equiv``
imc_hot        234,498  25     equivalent  2,854 s    final   ``make equiv-synth``, ``make equiv``
imc_migrate    382,585  136    equivalent  184 s      54639c6 ``make equiv-synth``, ``make equiv``
============== ======== ====== =========== ========== ======= =========================================

The routed netlists are the ``final.v`` of each unit's layout run in the Routed figures table,
proved with ``make equiv UNIT=name NETLIST=build/pnr/<name>/final.v``. The routed ``imc_memport``
and ``imc_alloc`` were proved on commit 54639c6 without stages, with two threads each. The routed
``imc_regs`` was proved on commit e955fa9 with the stages of its shipped-size proof, and the
routed ``imc_ingress`` on the final tree without stages, with two threads. The routed
``imc_ingress`` is built with ``TRACKERS=8 RESERVED=1``, so the same ``PARAMS`` elaborate its
reference.

============== ================= =========== ========== ======= =======================================
Unit           Size              Result      Wall clock Commit  Measured by
============== ================= =========== ========== ======= =======================================
imc_memport    shipped           equivalent  14 s       54639c6 ``make equiv UNIT=memport NETLIST=...``
imc_alloc      shipped           equivalent  18 s       54639c6 ``make equiv UNIT=alloc NETLIST=...``
imc_regs       shipped           equivalent  58 s       e955fa9 ``make equiv UNIT=regs NETLIST=...``
imc_ingress    TRACKERS=8,       equivalent  521 s      final   ``make equiv UNIT=ingress
               RESERVED=1                                       PARAMS="TRACKERS=8 RESERVED=1" ...``
============== ================= =========== ========== ======= =======================================

The gate-level tests and the reset from x below ran on the final tree with the netlist of ``make
synth`` (1,033,447 cells, 233 macros), every flop and macro word starting at x, beside other runs
on the same machine. In the RTL (``make test-top`` with the same two tests) ``partition`` runs
62,467 cycles and ``cold_read`` 17,051, with 125 memory reads and 134 writes.

=========================== ==== ======= ========= =========== =====================================
Test                        Seed Cycles  Result    Wall clock  Measured by
=========================== ==== ======= ========= =========== =====================================
``partition``               1    62,467  passed    473 s       ``make gate-test``
``cold_read``               1    17,051  passed    133 s       ``make gate-test``
reset from x                none 2,020   passed    12 s        ``make gate-reset``
=========================== ==== ======= ========= =========== =====================================

Both tests ran the same number of cycles on the netlist as in the RTL, and their DRAM images
checked clean (256 pages, 64 of them HOT, after ``partition``, and 320 pages, 2 HOT and 2 COLD,
after ``cold_read``). ``cold_read`` made 125 memory reads and 134 writes, as in the RTL. The reset
from x passed, and the RTL run without reset that must fail first failed with 9 outputs unknown.

Unknown values in the netlist
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Started from x, ``cold_read`` used to fail on the netlist, because no demotion was ever counted,
while the same netlist passed from known values. A migration buffer that had never started a job
kept an unreset tenant (``u_migrate.g_job[*].u_job.tenant_r``), and the engine's per-tenant sum of
job events used it as an index, with an event of 0. The RTL adds the 0 and stays known, but
synthesis built the sum as a select on the tenant's decode that the event did not gate. At the
first demotion of the other buffer every tenant's demotion count went x, the APB read of
CNT_DEMOTIONS returned x, and the testbench, which keeps read data in two-state variables, read it
as 0 until the test's limit. The tenant is now reset, and the sum adds a job's event only to the
tenant that the job names (commit 5578cfa). With an event of 0 the sum is the same whatever the
tenant holds, so the netlist and the RTL agree from every two-state start, which is why the
equivalence proofs held. The x came from the cell models alone.

A trace of the failing run also found these flops going x after reset in the netlist while the
RTL keeps them known. None of them stopped a test, and their RTL is unchanged:

* ``u_migrate.u_scan.rec_kept_r``, loaded under an ``if`` on a compare with the unreset
  ``rec_region_r``
* ``u_migrate.u_scan.walk_hi_r``
* ``u_migrate.u_scan.u_access.write_meets_read_r``
* ``u_alloc.u_mem.check_hit_r``
* ``u_migrate.u_scan.u_hot.wr_word_r`` and ``wr_mask_r``, the write port of the hot bits

What was not run
~~~~~~~~~~~~~~~~

* The whole design as one equivalence proof (about 972,000 cells). The units were proved one by
  one, and the glue of ``imc_top`` between them is not proved.
* ``make equiv-units`` on the final tree. It ran on commit 6b85fde, and the units that changed
  after it were proved again one at a time.
* Equivalence of a routed ``imc_cold`` (``LANES=1``), because its layout does not close, and of
  its synthesized netlist at that size. ``imc_hot``, ``imc_xlat`` and ``imc_migrate`` are not in
  the layout flow's list of units, so they have no routed netlist. The routed ``imc_regs`` was not
  proved again on the final tree.
* A gate-level run of the routed netlists, and any run with timing (SDF).
* The gate-level tests other than ``partition`` and ``cold_read``.
* A trace of the final netlist from x, so the list of flops above is that of the failing run.
