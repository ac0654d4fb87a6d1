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
``SYNTH_TIMEOUT``         1800         Seconds before a run is stopped and fails
``SYNTH_DERATE``          0.1          Share by which paths between registers are
                                       lengthened while the netlist is built
========================= ============ ==================================================

Each run writes its results to ``build/syn/<top>/``:

============================ ====================================================
File                         Contents
============================ ====================================================
``<top>.v``                  Netlist
``summary.txt``              Cells, registers, macros, the three slack figures
                             below and the ten worst paths
``timing.txt``               The ten worst paths in full
``endpoints.txt``            Every timing endpoint with its slack and worst start
``endpoints_no_wires.txt``   The same without wire loads
``estimate.txt``             The latest paths by the layout estimate, and the
                             largest operators
``results.txt``              Cells, area and slacks as synthesis reports them
``cells.txt``                Cell usage
``memories.txt``             Arrays that were built from flops
``synth.log``                Messages of the run
============================ ====================================================

The summary script fails the run if a report it reads is missing, empty or holds a line it cannot
parse, if the netlist is missing, and if the worst endpoint disagrees with the reported worst slack.
A run with a negative slack also ends with an error, after all files are written. The whole design
(about 575,000 cells) took four to ten minutes of CPU time and the largest unit about one minute.

Synthesis gives three views of timing, and each summary shows all three:

* The worst slack and the failing endpoints are those of the netlist as synthesis wrote it, with
  an ideal clock, wire loads estimated from fan-out and no repair. This is the figure that passes
  or fails a run.
* The same netlist timed without wire loads shows what the logic depth alone costs. A path that
  fails here has too many levels of logic for one cycle, and only the RTL can fix it.
* The layout estimate of synthesis adds wires, a clock tree and the buffering and sizing that
  layout is expected to do. It also lets input paths start later by the depth of the clock tree.

Synthesis builds each path just fast enough for its layout estimate and spends the rest on area. Its
netlist still has high fan-out nets driven by small cells, which layout is expected to buffer and
size, and most of the gap between the first two figures comes from them. Which paths are left that
close to the clock changes from run to run. After the encoder cut below, the whole design without
a derate missed the clock by 259.7 ps with wire loads on paths that had met by tens of ps in the
run before (``make synth``). We therefore build every path between registers as if it were 10%
longer (``SYNTH_DERATE``), which leaves room for the wire loads of the unbuffered netlist. The
clock and the constraints stay as they are, and the netlist is still timed against 3,125 ps. The
derate cost no area in the whole design (114,846 um2 against 114,693 um2 without it).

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

Every figure below was measured by the make target named in its row, on the tree as it stood
when these runs were made. The RTL of several units was still changing, so the figures will move.
``imc_cold`` is not in ``rtl/imc.f`` yet and is not part of the whole design. "Without wires"
gives the worst slack and the number of failing endpoints of the same netlist without wire loads.
Only ``imc_top`` and ``imc_cold`` were built with the 10% derate. The other rows come from earlier
runs without it (``imc_migrate`` from a run after the encoder cut) and were not run again. None of
these runs gave a warning.

================ ======== ========= ====== ========= ======== ============== ======== ======================================
Top              Cells    Registers Macros Worst     Failing  Without wires  Layout   Measured by
                                           slack                             estimate
================ ======== ========= ====== ========= ======== ============== ======== ======================================
imc_alloc        30,028   6,941     0      +213.3 ps 0        +469.7 ps, 0   +8 ps    ``make synth-unit UNIT=alloc``
imc_memport      22,720   5,312     0      +51.0 ps  0        +198.4 ps, 0   +31 ps   ``make synth-unit UNIT=memport``
imc_regs         29,150   6,067     0      +554.9 ps 0        +854.3 ps, 0   +525 ps  ``make synth-unit UNIT=regs``
imc_hot          121,596  31,270    8      +52.6 ps  0        +475.8 ps, 0   +35 ps   ``make synth-unit UNIT=hot``
imc_xlat         133,993  34,171    4      +11.6 ps  0        +312.5 ps, 0   +14 ps   ``make synth-unit UNIT=xlat``
imc_cold         231,257  50,716    56     -45.1 ps  7        +646.0 ps, 0   +8 ps    ``make synth-unit UNIT=cold``
imc_ingress      199,196  28,317    68     -120.5 ps 46       +442.9 ps, 0   +36 ps   ``make synth-unit UNIT=ingress``
imc_migrate      75,774   21,525    16     +7.2 ps   0        +403.3 ps, 0   +28 ps   ``make synth-unit UNIT=migrate``
imc_top          578,084  128,136   96     +183.6 ps 0        +606.9 ps, 0   +51 ps   ``make synth``
================ ======== ========= ====== ========= ======== ============== ======== ======================================

The rows of ``imc_memport``, ``imc_hot`` and ``imc_xlat`` were run again after those units got their
per-class and per-tenant paths, without the derate. The rows of ``imc_alloc``, ``imc_regs``,
``imc_cold``, ``imc_migrate`` and ``imc_top`` come from earlier trees, and ``make synth`` has not
been run on the whole design since those paths were added.

The macros are ``fakeregfile_64x64`` in ``imc_hot``, ``imc_ingress`` and ``imc_migrate``,
``fakeram7_256x256`` in ``imc_xlat``, and 24 ``fakeregfile_128x64`` with 32 ``fakeregfile_64x64``
in ``imc_cold``.

Failing paths
-------------

Each row gives the start and end of the worst path to a group of endpoints, its slack with and
without wire loads, and the RTL it runs through. Names are the flattened instance paths of the
netlist, with ``[*]`` for a group of bits. No path fails without wire loads, so none is too deep
for the clock by its logic alone. Every row below fails on the fan-out wire loads of an unbuffered
netlist. They are to be checked again after placement.

Seven paths of earlier runs were cut in the RTL, and the runs in the table above were made after
the cuts. ``imc_regs``, ``imc_hot``, ``imc_migrate`` and the whole design now have no failing
path. ``imc_cold`` met the clock without the derate and misses it with the derate, as listed
below.

========================================= ========= ========= ==========================================
Path                                      Before    After     Cut
========================================= ========= ========= ==========================================
``imc_ingress`` write mask                -310.4 ps +110.8 ps The head burst and its first address are
(``wr_mask_r``)                                               registers, loaded as the burst becomes
                                                              the head
``imc_hot`` read descriptor               -115.9 ps +157.8 ps Each beat's line range is worked out as
(``u_rd_data.head_end_r``)                                    it arrives and stored with its descriptor
``imc_regs`` counter read                 -74.1 ps  +451.2 ps The setup phase keeps the high half and
(``counter_high_setup_r``)                                    its carry, and the access phase adds them
``imc_cold`` parser                       -119.5 ps +360.4 ps The window is a register, and the parse
(``u_parser.o_chunk``)                                        step only picks between ready windows
``imc_hot_dec`` second stage in ``u_hot`` -135.5 ps +81.7 ps  Every word has its own base register,
(``u_rd_data.u_dec.o_line``)                                  and a 64 B slot goes through the word
                                                              adders, so the base no longer feeds all
                                                              adders and the output select
Dispatch of the ingress trackers          -89.1 ps  +315.1 ps Both possible next offers are read from
(``u_ingress.u_trackers.disp_r``)                             the table ahead, and the ready of
                                                              ``imc_xlat`` only picks one of them
``imc_alloc`` list counts                 -16 ps    +1,406 ps The list select is decoded into a
(``u_alloc.u_lists.count_r``)                                 one-hot register and the selected count
                                                              is stepped both ways a cycle ahead, so
                                                              every list update starts from flops
``imc_hot_enc`` first stage in            -76.9 ps  +640.0 ps Each 64-bit delta is two 32-bit subtracts
``u_migrate`` (``u_enc.s1_wdelta_r``)                         and the borrow between them, and the
                                                              second stage checks the widths from the
                                                              parts
========================================= ========= ========= ==========================================

The figures are the worst slack with wire loads at those endpoints, before and after. The first
four are from ``make synth-unit`` of their unit, the next two from ``make synth``, where they
failed (the unit runs met them). The allocator cut took two steps, and its figure after the cut is
from ``make synth`` without the derate; registering the select and the restore load alone left
the increment of the count failing at -59.2 ps. The encoder failed in ``make synth``. Its figure after the cut is
from ``make synth-unit UNIT=migrate`` without the derate, and in ``make synth`` with the derate its
worst endpoint has +635.9 ps. The decoder cut moved the same stage in ``imc_migrate`` from -10 ps
to +103.9 ps, and the dispatch cut moved its endpoints from +633 ps to +1,061.9 ps without wire
loads. The worst path of ``imc_cold`` runs from the parser's token state to its count of bytes in
hand (``avail_r``), and its compressor lanes meet with +747.9 ps, from the sequence queue into the
encoder's stream position. The worst path of ``imc_migrate`` (+7.2 ps) is
now the second stage of the decoder in its load step, and that of ``imc_hot`` (+30.9 ps, before the
encoder cut) the first stage of ``imc_hot_enc``.

**imc_ingress** (``make synth-unit UNIT=ingress``)

.. list-table::
   :header-rows: 1
   :widths: 22 22 10 10 36

   * - Start
     - End
     - Slack
     - Without wires
     - Through
   * - ``i_shared_trk_cap``
     - ``u_front.g_port[*].entry_r``
     - -121 ps
     - +443 ps
     - The shared tracker cap compare of ``imc_ingress_accept`` into the entry registers of ``imc_ingress_front`` (all 46 failing endpoints). The input is a flop of ``imc_regs`` at the top, where the path meets

**imc_cold** (``make synth-unit UNIT=cold``)

Without the derate the same RTL met the clock with +117.8 ps (230,749 cells, +645.1 ps without
wires, ``make synth-unit UNIT=cold SYNTH_DERATE=0``). With the derate 7 endpoints of the
decompressor's parser fail, and no endpoint of the compressor lanes. Both paths fan out the token
state to the whole decode before a late choice. We made two attempts at the clock in this round
(the encoder cut and the derate) and did not cut the parser again.

.. list-table::
   :header-rows: 1
   :widths: 22 22 10 10 36

   * - Start
     - End
     - Slack
     - Without wires
     - Through
   * - ``g_lane[*].u_dec.u_parser.in_token_r``
     - ``g_lane[*].u_dec.u_parser.avail_r``
     - -45 ps
     - +646 ps
     - The step size of the decode, then the read position and the bytes in hand, two 12-bit sums
       in a row (2 endpoints)
   * - ``g_lane[*].u_dec.u_parser.in_token_r``
     - ``g_lane[*].u_dec.u_parser.o_chunk``
     - -24 ps
     - +646 ps or more
     - The decode decision of ``imc_cold_dec_parser`` into the offset field of the chunk register,
       through the select nets of the chunk (5 endpoints)

**Whole design** (``make synth``)

The run before the encoder cut failed on its first stage in ``u_migrate`` (-76.9 ps, 16
endpoints) and on the allocator's list counts (``u_alloc.u_lists.count_r``, -16.1 ps, 5
endpoints). After the cut and without the derate it failed by 259.7 ps, with a total negative
slack of -268,249 ps, worst on the allocator's list counts and the read scheduler of ``imc_hot``
(``u_hot.u_rd_sched.bursts_r``). That run reached its time limit of 30 minutes on a loaded machine
while it wrote the endpoint list, so its count of failing endpoints is not known. With the derate
no endpoint fails. The worst paths of that run are:

.. list-table::
   :header-rows: 1
   :widths: 22 22 10 10 36

   * - Start
     - End
     - Slack
     - Without wires
     - Through
   * - ``i_rst_n``
     - ``u_migrate.g_job[*].u_job.u_load.beats_out_r``
     - +184 ps
     - +616 ps
     - The reset input into the beat count of a job's load step
   * - ``u_alloc.u_ctrl.state_r``
     - ``u_alloc.u_lists.count_r``
     - +206 ps
     - +832 ps
     - The list select and the ``count_r`` increment of ``imc_alloc_lists``
   * - ``u_hot.u_rd_sched.cur_line_r``
     - ``u_hot.u_rd_sched.credit_r``, ``bursts_r``
     - +217 ps
     - +674 ps
     - The line position of the read scheduler into its credits and burst table (the next eight
       worst endpoints)

The worst path without wire loads (+606.9 ps) runs from the burst length of port 3 into its entry
register in ``imc_ingress_front``.

Layout
------

We place and route the block unit by unit with the stock OpenROAD-flow-scripts on ASAP7. The whole
design has about 915,000 cells, and a block past 40,000 cells is laid out at reduced sizes or unit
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
units come from the Results table above, on earlier trees.

================ =============== ========================== ========= ======================================
Unit             Shipped size    Parameters                 Cells     Reason
================ =============== ========================== ========= ======================================
``imc_memport``  same            none                       22,822    Under 40,000 cells
``imc_regs``     same            none                       30,880    Under 40,000 cells
``imc_alloc``    same            none                       29,899    Under 40,000 cells
``imc_ingress``  199,196 cells   ``TRACKERS=8 RESERVED=1``  42,780    The trackers are the part that
                                                                      scales. Eight keep one reserved
                                                                      tracker per tenant and four shared
                                                                      ones, so the shared cap paths stay.
                                                                      The port fronts and buffers (68
                                                                      macros) stay whole and are about
                                                                      38,000 cells alone (40,362 with five
                                                                      trackers)
``imc_cold``     231,257 cells   ``LANES=1``                58,267    One compressor and one decompressor
                                                                      lane, the smallest build. The lanes
                                                                      are alike and share only the start
                                                                      inputs
``imc_xlat``     133,993 cells   not laid out                         Its top has no size parameter. Its
                                                                      sets and ways are package constants
                                                                      that set widths across the unit
``imc_hot``      121,596 cells   not laid out                         Its top has no size parameter, and
                                                                      the tenant count is a package
                                                                      constant
``imc_migrate``  75,774 cells    not laid out                         Its top has no size parameter, and it
                 and a codec                                          holds a whole ``imc_cold`` of four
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
machine shared with other work (load averages between 20 and 150 on 8 cores).

=============== ======= ======== ===== ======== ======= ======== ======= ===== ======== ======= ================================
Unit            Cells   Area     Util  WC setup WC hold BC setup BC hold DRC   Unrouted Minutes Measured by
                        um2      %
=============== ======= ======== ===== ======== ======= ======== ======= ===== ======== ======= ================================
``imc_memport`` 29,222  3,718    52.3  +307.6   +8.1    +653.9   +3.7    0     0        10      ``make pnr-unit UNIT=memport``
``imc_regs``    33,385  4,467    47.7  +439.5   +22.5   +726.3   +10.8   0     0        10      ``make pnr-unit UNIT=regs``
``imc_alloc``   34,098  4,763    48.9  +601.4   +14.4   +879.4   +3.8    0     0        16      ``make pnr-unit UNIT=alloc``
``imc_ingress`` 60,754  22,990   48.1  +682.3   +15.9   +840.0   +10.2   0     0        21      ``make pnr-unit UNIT=ingress``
``imc_cold``    not met                                                  478   not all  16      ``make pnr-unit UNIT=cold``
=============== ======= ======== ===== ======== ======= ======== ======= ===== ======== ======= ================================

``make pnr`` then ran all five units in one call, two at a time, in 997 s (about 17 minutes) at
load averages of 10 to 30. It gave the same figures for the four units that close, each in 4 to
11 minutes, and the same 478 violations in ``imc_cold``, so it fails.

Every unit but ``imc_cold`` met every check. Hold repair added 289 to 669 buffers in the three
small units, whose clock trees have under 5 ps of skew, and 5,446 in ``imc_ingress``, whose tree
has 309 ps of skew among its 68 macros. The cells column counts these buffers and those of the
other repairs. The area of ``imc_ingress`` includes its macros (15,917 um2).

``imc_cold`` did not close in two attempts. Both met setup and hold after global routing, and
both left DRC violations on M4 in detailed routing, so the flow stopped with unrouted nets and
wrote no final report. In the first, with the flow's own macro placement, 478 violations stayed
at the pins of two macros that the placer had put 2.6 um apart, mirrored so that their pins
faced each other (16 minutes). In the second we placed the 14 macros in columns with their pins
behind channels of 6 um, and 1,319 violations stayed, almost all at the pins of one column of
``fakeregfile_128x64`` (19 minutes). The configuration is back at the first attempt's settings.
The 2 um halo that the platform's macros get here is far below the platform's own 10 um, and a
wider halo is the next thing to try.

Each run leaves its routed netlist at ``build/pnr/<unit>/final.v``, a copy of the flow's
``results/asap7/imc_<unit>/base/6_final.v``. The equivalence check must elaborate the RTL with
the parameters of the table in Sizes laid out. The figures of each run are in
``reports/asap7/imc_<unit>/base/6_signoff.rpt``, written by a hook at the end of the flow
(``syn/pnr/signoff.tcl``).

What was not run
----------------

Synthesis does not time hold, so the minimum delays and the hold uncertainty are checked only in
layout, unit by unit (Layout above). The layout of ``imc_xlat``, ``imc_hot``, ``imc_migrate``
and of the whole block, equivalence of the netlists to the RTL and a simulation of the netlist
have not been run. ``imc_cold`` is timed on its own only. Of the runs above,
``imc_ingress`` and ``imc_cold`` miss their clock by the netlist figure, so they do not pass
``make synth-unit`` yet. The units other than ``imc_migrate`` and ``imc_cold`` were not run again
after the encoder cut, and none of them with the derate.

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
``imc_hot`` had not finished after ten minutes, and with them it took four and a half.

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

Every run below was made on this tree, on a machine of 8 cores shared with other work (load
average between 30 and 110), so the wall clocks are long by an unknown factor. The equivalence
runs had four threads each.

The synthesized netlists were written by ``make equiv-units`` at shipped size. Its proofs of
the units with macros were refused because the job then read the macros twice, so after that fix
every unit was proved again with ``make equiv UNIT=name NETLIST=... STAGES=...`` on the same
netlists and stages, which gave the figures below. Macros are boxes compared at their pins.

============== ======== ====== ==================== ========== ======================================
Unit           Cells    Macros Result               Wall clock Measured by
============== ======== ====== ==================== ========== ======================================
imc_memport    23,058   0      equivalent           33 s       ``make equiv``
imc_alloc      29,922   0      equivalent           59 s       ``make equiv``
imc_regs       30,180   0      equivalent           76 s       ``make equiv``
imc_hot        123,313  8      equivalent           265 s      ``make equiv``
imc_xlat       133,599  4      equivalent           787 s      ``make equiv``
imc_cold       230,425  56     equivalent           659 s      ``make equiv``
imc_ingress    200,061  68     equivalent           2,880 s    ``make equiv``
imc_migrate    378,195  104    equivalent           1,112 s    ``make equiv``
============== ======== ====== ==================== ========== ======================================

The routed netlists come from the layout flow's runs of each unit (``final.v`` of the unit's
layout folder), at the sizes that the layout flow's settings give. Each was proved with the
stages of our own synthesis of the unit at the same size, which are only hints to the proof. The
layout flow ran again while we worked, so the table gives the last netlist of each unit that we
proved. Earlier routed netlists of ``imc_memport`` and ``imc_alloc`` were proved as well, in
162 s and 103 s.

============== ================= ==================== ========== =======================================
Unit           Size              Result               Wall clock Measured by
============== ================= ==================== ========== =======================================
imc_memport    shipped           equivalent           50 s       ``make equiv UNIT=memport NETLIST=...``
imc_alloc      shipped           equivalent           42 s       ``make equiv UNIT=alloc NETLIST=...``
imc_regs       shipped           equivalent           214 s      ``make equiv UNIT=regs NETLIST=...``
imc_ingress    TRACKERS=8,       equivalent           238 s      ``make equiv UNIT=ingress
               RESERVED=1                                        PARAMS="TRACKERS=8 RESERVED=1" ...``
============== ================= ==================== ========== =======================================

Two units were also proved as synthesized at the layout flow's reduced sizes, with
``make equiv-synth`` and ``make equiv`` and the same ``PARAMS``: ``imc_ingress`` with
``TRACKERS=8 RESERVED=1`` (42,702 cells, 49 s) and ``imc_cold`` with ``LANES=1`` (58,228 cells,
51 s). The ``LANES`` parameter of ``imc_cold`` comes from the layout work and is not on this
tree, so that proof ran on a copy of the layout branch's sources with these targets added.

The gate-level runs used the netlist of ``make synth`` on this tree (916,125 cells, 194,325
registers, 184 macros; worst setup slack -6.7 ps on 2 endpoints of the decompressor's parser,
which does not matter to a simulation without timing). The cycle counts of ``partition`` and of
``cold_read`` in the RTL are 58,175 and 18,586.

=========================== ==== ======= ================= =========== ===================
Test                        Seed Cycles  Result            Wall clock  Measured by
=========================== ==== ======= ================= =========== ===================
``partition``               1    58,175  passed            18 min 20 s ``make gate-test``
``cold_read``               1    63,498  failed            9 min 50 s  ``make gate-test``
``cold_read``, random start 1    unknown killed, no result 24 min 44 s ``make gate-test``
``cold_read``, known start  1    18,586  passed            2 min 1 s   ``make gate-test``
``cold_read``, SEED=2 start 1    18,586  passed            1 min 56 s  ``make gate-test``
reset from x                none 2,020   passed            2 min 30 s  ``make gate-reset``
=========================== ==== ======= ================= =========== ===================

``partition`` ran the same number of cycles on the netlist as on the RTL, and its DRAM image
checked clean (256 pages, 62 of them HOT). ``cold_read`` failed on the netlist started from x.
CNT_DEMOTIONS of tenant 0 was still 0 after 60,000 cycles where 4 were expected, and fewer memory
reads reached the DRAM model than in the whole RTL test (160 against 189). Started from known
values instead (``GATE_INIT=known``, every cell flop random and every macro word 0), the same
netlist passed ``cold_read`` in 18,586 cycles with 189 memory reads and 132 writes, exactly as the
RTL, with the start values of ``SEED`` 1 and of ``SEED`` 2 (the test's own seed was 1 in both).
The equivalence proofs of ``imc_migrate``, ``imc_cold`` and ``imc_regs`` show that the netlist
does what the RTL does from any start, so the failure from x comes from an x that the cell models
carry where the RTL's conditions drop it.

A run from x with a watcher on the block's outputs (not committed) saw no x on the memory port or
the tenant ports. The first x was on ``o_prdata`` with ``o_pready`` high, at cycle 10,182, while
the test polls the demotion count. The testbench keeps read data in two-state variables, so the
count reads as 0 and the test waits until its limit. Which flop holds the x is not found. A run
from random two-state values (``GATE_TESTS=cold_read:1:random``) was ended by the system with
signal 9 before it finished, at a time when the shared machine had little memory left.
``cold_read`` from x stays a known issue in the README, because a start from x is the check that
sign-off asks for.

What was not run
~~~~~~~~~~~~~~~~

* The whole design as one equivalence proof (916,125 cells). The units were proved one by one,
  and the glue of ``imc_top`` between them is not proved.
* Equivalence of a routed ``imc_cold`` (``LANES=1``), because its layout run stopped in detailed
  routing with unrouted nets. Its synthesized netlist at that size was proved (see above).
  ``imc_hot``, ``imc_xlat`` and ``imc_migrate`` are not in the layout flow's list of units, so
  they have no routed netlist.
* A gate-level run of the routed netlists, and any run with timing (SDF).
* The gate-level tests other than ``partition`` and ``cold_read``.
* ``make equiv-units`` from start to end after the fix of the job file. Its steps ran one by one
  as described under Results.
