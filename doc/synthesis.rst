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
(about 575,000 cells) took four to seven minutes of CPU time and the largest unit about one minute.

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
size, and most of the gap between the first two figures comes from them. A path that fails only with
wire loads may therefore close in layout, and should be looked at again after placement. Paths
within some tens of ps of zero also move by up to about 150 ps between runs after small changes
elsewhere in the design.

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
to an output one third. The reset ``i_rst_n`` is synchronous and reaches data pins only, so it is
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
None of these runs gave a warning.

================ ======== ========= ====== ========= ======== ============== ======== ======================================
Top              Cells    Registers Macros Worst     Failing  Without wires  Layout   Measured by
                                           slack                             estimate
================ ======== ========= ====== ========= ======== ============== ======== ======================================
imc_alloc        28,929   6,850     0      +30.9 ps  0        +378.5 ps, 0   +1 ps    ``make synth-unit UNIT=alloc``
imc_memport      22,720   5,312     0      +51.0 ps  0        +198.4 ps, 0   +31 ps   ``make synth-unit UNIT=memport``
imc_regs         28,954   6,067     0      +451.2 ps 0        +553.0 ps, 0   +187 ps  ``make synth-unit UNIT=regs``
imc_hot          121,596  31,270    8      +52.6 ps  0        +475.8 ps, 0   +35 ps   ``make synth-unit UNIT=hot``
imc_xlat         133,993  34,171    4      +11.6 ps  0        +312.5 ps, 0   +14 ps   ``make synth-unit UNIT=xlat``
imc_cold         222,111  48,612    56     +119.8 ps 0        +694.7 ps, 0   +3 ps    ``make synth-unit UNIT=cold``
imc_ingress      199,196  28,317    68     -120.5 ps 46       +442.9 ps, 0   +36 ps   ``make synth-unit UNIT=ingress``
imc_migrate      77,271   21,511    16     +15.7 ps  0        +401.0 ps, 0   +36 ps   ``make synth-unit UNIT=migrate``
imc_top          580,406  128,115   96     -76.9 ps  21       +472.3 ps, 0   +18 ps   ``make synth``
================ ======== ========= ====== ========= ======== ============== ======== ======================================

The rows of ``imc_memport``, ``imc_hot`` and ``imc_xlat`` were run again after those units got their
per-class and per-tenant paths. The other rows, ``imc_top`` included, come from the tree before
that change, and ``make synth`` has not been run on the whole design since.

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

Six paths of earlier runs were cut in the RTL, and the runs in the table above were made after
the cuts. ``imc_regs``, ``imc_hot``, ``imc_migrate`` and ``imc_cold`` now have no failing path.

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
========================================= ========= ========= ==========================================

The figures are the worst slack with wire loads at those endpoints, before and after. The first
four are from ``make synth-unit`` of their unit, and the last two from ``make synth``, where they
failed (the unit runs met them). The decoder cut moved the same stage in ``imc_migrate`` from
-10 ps to +103.9 ps, and the dispatch cut moved its endpoints from +633 ps to +1,061.9 ps without
wire loads. The worst path of ``imc_cold`` (+119.8 ps) now runs from the
parser's token state to its count of bytes in hand (``avail_r``), and the worst of ``imc_hot``
(+30.9 ps) and of ``imc_migrate`` (+15.7 ps) is the first stage of ``imc_hot_enc``, where word 0
feeds the 64-bit subtract of every other word.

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

**Whole design** (``make synth``)

This run was made after the six cuts above, on the tree as it then stood. Every failing endpoint
is in one of the rows below. Its layout estimate (+18 ps) is also on the first stage of
``imc_hot_enc``, in ``u_migrate``.

.. list-table::
   :header-rows: 1
   :widths: 22 22 10 10 36

   * - Start
     - End
     - Slack
     - Without wires
     - Through
   * - ``u_migrate.g_job[*].u_job.enc_in_line_r``
     - ``u_migrate.g_job[*].u_job.u_enc.s1_wdelta_r``
     - -77 ps
     - +472 ps
     - First stage of ``imc_hot_enc`` (16 endpoints). Copies of word 0 that split its fan-out have to be registers in the callers, because inside the encoder word 0 is one net from one flop
   * - ``u_alloc.u_ctrl.state_r``
     - ``u_alloc.u_lists.count_r``
     - -16 ps
     - +609 ps
     - The list select and the ``count_r`` increment of ``imc_alloc_lists`` (5 endpoints). The unit run meets it

What was not run
----------------

Synthesis does not time hold, so the minimum delays and the hold uncertainty are checked only in
layout, which has not been run. Neither has the fast corner, equivalence of the netlists to the
RTL, nor a simulation of the netlist. ``imc_cold`` is timed on its own only. Every run above
misses its clock by the netlist figure except ``imc_alloc``, ``imc_memport``, ``imc_xlat``,
``imc_regs``, ``imc_hot``, ``imc_migrate`` and ``imc_cold``, so none of the others passes
``make synth`` or ``make synth-unit`` yet. The units other than ``imc_hot``, ``imc_migrate`` and
``imc_ingress`` were not run again after the last two cuts.
