Lamongan-LL synthesis and physical flow
=======================================

Lamongan-LL is taken to layout with the stock OpenROAD flow scripts on the ASAP7 PDK, at one
480 MHz core clock (2,083 ps). The whole tile is far past the 40,000 cells that the flow lays
out in reasonable time, so the layout runs unit by unit. Every run uses the same configuration
(``syn/config.mk``) and the same constraints (``syn/constraints.sdc``), and you choose the unit
with ``DESIGN_NAME``. Synthesis of the full tile (``make synth``) uses the same files with
``DESIGN_NAME=lmg_tile``.

Running the flow
----------------

The flow is found through ``FLOW_HOME`` (the ``flow`` folder of OpenROAD-flow-scripts). Results,
reports and logs go to ``build/syn/``. None of them is committed.

=============================== ==========================================================
Command                         Result
=============================== ==========================================================
``make synth``                  Synthesis of the full default build (``lmg_tile``),
                                bottom-up, and its timing at both corners with leaf models
``make synth-UNIT``             The same for one unit, for example ``make synth-lmg_fec``
``make synth-models-DESIGN``    A design with a leaf list (``lmg_tile``, ``lmg_replay``,
                                ``lmg_red_alu`` or ``lmg_sec``) bottom-up, timed with leaf
                                models
``make synth-bottom-up-DESIGN`` The same, timed flat after joining the netlists
``make synth-units``            Every unit of ``SYN_UNITS``, one after another
``make synth-parts``            Every part of ``SYN_PARTS`` (one reduction lane, one AES
                                pipeline, one GHASH block), for units too large to run whole
``make pnr``                    Every unit of ``PNR_UNITS`` from RTL to a routed layout,
                                then the sign-off check below
``make pnr-UNIT``               The same for one unit, for example ``make pnr-lmg_fec`` or
                                ``make pnr-lmg_fec_decode``
``make gatesim``                Every unit of ``GATESIM_UNITS`` synthesized if needed, then
                                its netlist simulated in Icarus (see Gate-level simulation)
``make gatesim-UNIT``           The same for one unit, named as for ``make pnr-UNIT``
``make gatesim-rtl``            The same testbenches on the RTL in Verilator
``make gatesim-top``            Top-level tests with the netlists of seven units in one
                                port, in Verilator (see Gate-level simulation)
=============================== ==========================================================

Two units have a build parameter that selects the receive half. You synthesize it with the
flow's own variables, for example::

   make synth-lmg_fec FLOW_VARIANT=decode VERILOG_TOP_PARAMS="Decode 1"
   make synth-lmg_crc FLOW_VARIANT=check VERILOG_TOP_PARAMS="Check 1"

A configuration struct is given the same way, by the name of a configuration of ``lmg_pkg``.
``lmg_red_ctx`` at 16 contexts, for example, is::

   make synth-lmg_red_ctx FLOW_VARIANT=small VERILOG_TOP_PARAMS="Cfg lmg_pkg::LmgCfgSmall"

``make synth`` keeps every unit of the tile above 1,000 NAND2 equivalents as its own module
(``SYNTH_HIERARCHICAL``), so that the report can give the cells and area of each unit. Note
that synthesis does not optimize across a kept module boundary, so the tile's slack after
synthesis is pessimistic where a path crosses one. ``lmg_replay`` run alone shows the size of
the effect: its worst setup slack at WC is 319.9 ps flat and 97.2 ps with
``lmg_replay_nak_queue`` kept as a module, on the same RTL (``make synth-lmg_replay`` and ``make
synth-lmg_replay SYNTH_HIERARCHICAL=1 FLOW_VARIANT=hier``). A run uses at most three threads
(``NUM_CORES``).

A run reads the RTL through the file list of the build that holds the unit (``lmg_sec`` and
its submodules from ``rtl/lmg_sec.f``, every other unit from ``rtl/lmg_default.f``), so the
unit is elaborated exactly as in the tile, with its default parameters. To lay out a frozen
copy of the RTL, give ``LMG_ROOT`` the root of that copy.

Timing reports
~~~~~~~~~~~~~~

``syn/timing.tcl`` runs OpenSTA inside OpenROAD at both corners and prints one line per
corner with the worst slack and total negative slack for setup and hold. After synthesis it
reads the netlist without parasitics and with ideal clocks. Reset pins are not timed at that
stage because the reset nets are buffered only at placement, and the flow times them from
then on. Hold slack after synthesis is given for information only, because hold buffers are
added after clock tree synthesis. The full paths are in
``build/syn/reports/asap7/DESIGN/VARIANT/synth_timing.rpt``.

The same report lists every unit with its cells, area, macros and the slack, start point and
end point of its worst setup path at WC, followed by the macros by shape and the full worst
path of each unit. A path belongs to the unit that holds its end point, and the units of
``lmg_port`` are summed over the four ports. ``syn/check_timing.py`` reads the report after
every ``make synth`` and ``make synth-UNIT`` and fails when the report, the summary of a
corner, a section or a unit of the tile is missing, or when a unit line does not parse. It
prints the figures of each unit.

After routing, ``make pnr-UNIT`` runs the same script on the final database with the
extracted parasitics and propagated clocks. It also counts the signal nets with two or more
pins and those of them without a wire, takes the router DRC count from the detailed route and
the cells, area and utilization from the flow's final report, and writes them to
``final_timing.rpt`` as a ``route:`` and a ``layout:`` line. ``syn/check_timing.py`` then
reads that report as after synthesis. It fails when a corner line, a section, the unit line,
the ``route:`` line or the ``layout:`` line is missing or does not parse, when a net is not
routed, when the router left a DRC violation, or when either corner has negative setup or hold
slack. It prints the figures as one row of the table under Layout results.

Corners
~~~~~~~

============ ============== ======== ============ ==========================================
Corner       Library        Voltage  Temperature  Checks
============ ============== ======== ============ ==========================================
WC (slow)    RVT, SS        0.63 V   100 C        Setup and hold, synthesis mapping
BC (fast)    RVT, FF        0.77 V   25 C         Setup and hold
============ ============== ======== ============ ==========================================

The fakeram macros have one timing model, which is used at both corners.

Bottom-up run of the tile
~~~~~~~~~~~~~~~~~~~~~~~~~

The tile is too large for one synthesis run on a shared machine, so it is built bottom-up.
Each leaf is synthesized flat on its own by the same flow as ``make synth-UNIT``, once per
parameter set. The logic above the leaves (the glue) is then synthesized flat with every leaf
as a black box. ``make synth-bottom-up-DESIGN`` joins the netlists and times them flat with
``syn/timing.tcl`` at both corners, which the tile cannot afford here. ``make synth`` runs
``make synth-models-lmg_tile`` instead, which times the glue with a timing model of every leaf
(see "Timing with leaf models" below). ``syn/check_timing.py`` checks either report as after
any other run. The unit table of the tile
lists the same units as before. A flat leaf netlist keeps the instance names of its registers,
so the worst path of every part of a leaf is found, but the logic cells that synthesis names
itself are counted under the leaf and not under its parts. The single run of the whole tile is
still there as ``make synth-lmg_tile``.

===================================== =========================================================
Step                                  Result in ``build/syn/``
===================================== =========================================================
Leaf ``MODULE`` or ``MODULE/VARIANT`` ``leaves/MODULE.v`` or ``leaves/MODULE_VARIANT.v``, with
                                      the module renamed to the file name
Leaf timing and models                ``leaves/LEAF.CORNER.lib``, ``.timing`` and ``.paths``
                                      for WC and BC, listed in ``leaves/LEAF.models``
Glue                                  ``glue/DESIGN.v``
Join and timing (flat)                ``reports/asap7/DESIGN/bottom_up/synth_timing.rpt``
Second leaf models at design slews    ``slews/DESIGN/LEAF.slews`` and ``LEAF.CORNER.lib``
Timing with leaf models               ``reports/asap7/DESIGN/models/synth_timing.rpt`` (first
                                      pass in ``models_first``)
===================================== =========================================================

The leaves of a design are listed in ``SYN_LEAVES_DESIGN`` in the ``Makefile``. A leaf with
other than default parameters is written ``MODULE/VARIANT``, and ``SYN_PARAMS_LEAF`` gives the
top parameters of its run (``lmg_crc/check`` is ``Check 1`` and ``lmg_fec/decode`` is ``Decode
1``). Its run uses the flow variant of the same name, so it is the run of ``make synth-lmg_crc
FLOW_VARIANT=check VERILOG_TOP_PARAMS="Check 1"``, and a netlist that is already there is
reused. A leaf is synthesized once however many instances it has. The 96 lanes of the reduction
ALU, for example, cost one run of ``lmg_red_lane``. ``SYN_LEAF_JOBS`` (2) leaf runs go at once.

The glue run gives every leaf module without a type parameter to the front end as a black box
(``SYNTH_BLACKBOXES``), so that its body is never elaborated. Each black-box instance keeps its
parameter values, and ``syn/leaves.tcl``, which the flow runs after elaboration
(``SYNTH_CANONICALIZE_TCL``), binds it to the leaf whose ``SYN_PARAMS_LEAF`` it matches. Every
leaf of a module with more than one leaf must therefore name the parameters that tell them
apart (``lmg_crc`` is ``Check 0`` and ``lmg_fec`` is ``Decode 0``). The slang front end cannot
black-box a module that has a type parameter (``lmg_tx_pack``, ``lmg_rx_order`` and
``lmg_apb_bridge``). Such a module is elaborated, its copies carry no parameter values, and it
may have only one leaf. The script then reads the ports of each leaf netlist in place of the
black box, and the elaborated bodies are dropped before synthesis. The glue run fails when an
instance matches no leaf or more than one, when a leaf has no instance, or when a leaf port is
missing or differs in width from the instance.

The joined netlist has the same pessimism as a hierarchical run, because synthesis does not
optimize across a leaf boundary and a constant on a leaf input is not propagated into the
leaf. A build constant that a leaf needs is therefore a parameter of the leaf (``Sec`` of
``lmg_rx_order``).

``lmg_replay`` with ``lmg_replay_nak_queue`` as its leaf (``make synth-bottom-up-lmg_replay``)
checks the method against the flat and hierarchical runs of the same RTL (``make
synth-lmg_replay`` and ``make synth-lmg_replay SYNTH_HIERARCHICAL=1 FLOW_VARIANT=hier``). All
three netlists hold the same 2,618 flip-flops. In all three the worst path at WC runs from the
input ``rx_ctl`` (the ACK type or sequence of the peer header) through the NAK queue search to
its ``entry_q``, and the bottom-up slack is within 35 ps of that of the hierarchical run. An
earlier bottom-up run took about one minute of processor time and peaked at 0.3 GB. The time and
memory of the run below were not measured.

=============================== ======= ========== ========== ========== ==========
``lmg_replay`` run              Cells   Area (um2) Setup WC   TNS WC     Setup BC
=============================== ======= ========== ========== ========== ==========
Flat                            13,972  24,555     319.9      0          698.8
Hierarchical                    15,437  24,658     97.2       0          646.5
Bottom-up                       17,138  24,794     63.1       0          650.9
=============================== ======= ========== ========== ========== ==========

Of the bottom-up cells, 2,782 are in the NAK queue and 14,356 (with the 8 macros) in the
glue.

Before the replay timer gate (``link.data_enable`` on the timer operation) and the two changes
below, the same three commands gave -150.7 ps flat (TNS -1,205.6 ps), -390.6 ps hierarchical
and -373.0 ps bottom-up. The gate alone gave 77.7 ps flat on the same path, which shows how far
the mapping of unchanged logic can move the figure. The flat run failed only at the enables
(``ce_in``) of the eight replay RAM macros. That path ran from the ACK sequence of ``rx_ctl``
through the window compare, the replay count of the NAK sequence and the NAK queue search to
the go-back-N start, which gated the read of the chosen replay. The hierarchical and bottom-up
runs failed at ``entry_q`` of the NAK queue, because the sequence of a queue operation was
selected by whether the NAK lay in the window, and the queue search started only after that
compare.

* The RAM is read in every read cycle that has a candidate, and a go-back-N start in that cycle
  drops only the choice. Its data is then never sent.
* The sequence of a queue operation is selected by the ACK type of the header alone. A NAK that
  is not taken also holds off the timer operation, so no operation acts on a sequence that the
  old select would have changed.

With the first change alone the flat run met by 234.8 ps and the bottom-up run still missed by
383.5 ps. Neither change alters the cycle of any operation, so the NAK-to-replay latency stays
at 19 cycles (``make test``, top test ``nak_latency``).

``lmg_red_alu``, which was stopped at 12.4 GB as one run, goes through bottom-up with
``lmg_red_lane`` as its only leaf (``make synth-bottom-up-lmg_red_alu``). The lane is
synthesized once and placed 96 times, and the glue is the operand and result selection of the
three stages. The run took under 6 minutes. Yosys peaked at 0.27 GB, reading the joined
netlist into the database at 2.0 GB, and the timing step at 3.9 GB (the largest process,
sampled every 3 seconds). The run predates the carry select of the integer lane (see
``lmg_red_stage`` under Results).

=============================== ======= ========== ========== ========== ==========
``lmg_red_alu`` run             Cells   Area (um2) Setup WC   TNS WC     Setup BC
=============================== ======= ========== ========== ========== ==========
Bottom-up                       776,117 103,955    -94.4      -16,204.8  727.5
=============================== ======= ========== ========== ========== ==========

The 96 lanes hold 724,704 cells (96 times the 7,549 of the lane run) and 90,292 um2, and their
worst slack is the -94.4 ps above. The glue holds 51,413 cells and 13,663 um2, and its worst
slack is 992.3 ps.

The worst path at WC starts at the input ``alu_req`` and ends at ``u_word.high_q1`` of the
integer lane. The input bit drives 129 pins without a buffer, which adds 257 ps on the net and a
slow edge at the first gate. Synthesis does not buffer such a net, because the flow repairs
fanout only at placement. The lane run alone has 242.3 ps on a path of the same shape.

The glue elaboration of the whole tile is small: an elaboration with the options of the glue
run (a Yosys run outside make) peaked at 0.56 GB, and ``syn/leaves.tcl`` then bound all 142
leaf instances, with port-only stand-ins for the leaf netlists. The flat timing step is the
limit. It took 3.9 GB for the 776,117 cells of ``lmg_red_alu``, and the joined tile will hold
at least 5.3 million cells (four ports of about 1.1 million, the reduction ALU and the context
units). At the same rate, the flat timing of the tile needs about 27 GB, which is more than
this machine has, so the tile is timed with leaf models.

Timing with leaf models
~~~~~~~~~~~~~~~~~~~~~~~

``make synth-models-DESIGN`` (and ``make synth`` for the tile) times a bottom-up design in two
steps, both with the standalone OpenSTA (``sta``), which needs no layout database.

After its synthesis, ``syn/leaf_timing.tcl`` reads each leaf netlist once per corner with
``syn/constraints.sdc``, as if the leaf were a design of its own. It first writes the
extracted timing model of the leaf (``write_timing_model``), a Liberty cell with setup and
hold margins from each input to the leaf clock, clock-to-output delays, and input-to-output
delays for paths that cross the leaf without a register. It then excludes the paths from the
leaf inputs and to the leaf outputs and times what is left, which is the inside of the leaf
(register to register, register to macro and macro to register). It writes the worst slack
and total negative slack of the inside, the cells, area, macros and worst inside path of each
scope of the flat netlist, and the slew of every input bit in the leaf run.

``syn/timing_models.tcl`` then reads the glue netlist with the leaf models as library cells at
both corners and the same ``syn/constraints.sdc``. It times the glue and every path that
crosses a leaf boundary. The figure of the design at a corner is the worse of that and the
inside of every leaf. The total negative slack adds each leaf's inside figure once per
instance. The report has the usual corner lines, unit table, macro section and worst path of
each unit, so ``syn/check_timing.py`` reads it as any other. It also has these lines, which
the check prints:

=================== ===========================================================================
Line                Content
=================== ===========================================================================
``boundary:``       Slacks of the glue and the leaf boundaries at one corner
``leaf:``           Instances and inside slacks of one leaf at one corner
``worst:``          Whether the worst setup or hold slack of a corner is at the boundaries or
                    inside a leaf, and which
``design slews:``   Leaves whose models were written at the input slews of the design
``slow inputs:``    Count of leaf input pins whose slew at WC in the design is more than 10 ps
                    above that of the model run, followed by the ten worst (``slow input:``)
=================== ===========================================================================

The setup and hold margins of a model are single numbers, valid for the input slews of the
run that wrote it. The timing therefore runs in two passes. The first pass takes the slew of
every leaf input pin in the design at each corner, worst over the instances of the leaf, and
marks a leaf whose input switches more than 10 ps slower than in its own run. For each marked
leaf it writes these slews to ``build/syn/slews/DESIGN/LEAF.slews``. ``syn/leaf_model.tcl``
then writes a second model of that leaf at both corners, with each input given its design slew
(``set_input_transition``) in place of the input driver of the constraints. The second pass
times the glue again with those models, and its report gives the figures of the design. A slew
file is rewritten only when it changes, so a repeated run does not model the leaves again.

Cells, area and macros of a unit are counted from the glue netlist and from each leaf
netlist, once per instance, so they equal those of the flat join. A unit that holds part of a
leaf gets that part's inside worst path, with the instance path of the leaf in front. A path
that ends at a leaf input is counted under the unit of the leaf instance. Macro area is the
size in the macro LEF, as in the layout database of the other runs.

The method assumes the following, and leaves these effects out:

* There is no optimization across a leaf boundary, as in the flat join of the bottom-up run.
* Clocks are ideal in both steps, as in every synthesis report.
* A second model is taken at the worst slew of each input over the instances of its leaf, so
  the other instances are timed slightly pessimistically.
* A leaf without slow inputs keeps its first model, whose margins are taken with
  ``BUFx2_ASAP7_75t_R`` driving its inputs. Its margins and input-to-output delays include
  the delay of that driver, which the glue adds again, so a path into such a leaf is
  pessimistic by a few picoseconds.
* Output delays of a model follow the load in the design, through the table of the cell that
  drives the leaf output.
* Reset pins are not timed, as in the flat runs.

The model writer of the OpenSTA in use takes the input-to-output and clock-to-output delays
over every corner defined in its run, so a BC model written next to WC would carry WC delays.
Each corner of a leaf therefore has its own run.

The two small bottom-up designs are timed both ways on the same netlists, with the
figures below (the flat join with ``make synth-bottom-up-DESIGN``, the models with ``make
synth-models-DESIGN``). Cells and area of every unit are the same in both. These runs are of
the current RTL, which is later than that of the bottom-up figures above.

=========================== ========== ========== ========== =========================================
Run                         Setup WC   TNS WC     Setup BC   Worst path at WC
=========================== ========== ========== ========== =========================================
``lmg_replay`` flat join    -348.6     -30,687.3  585.0      ``rx_ctl[20]`` to ``entry_q[0]`` of the
                                                             NAK queue
``lmg_replay`` models       -348.6     -3,616.1   583.5      ``rx_ctl[20]`` to the NAK queue input
                                                             ``op_seq[0]``
``lmg_red_alu`` flat join   -383.5     -143,555.2 612.4      ``alu_req[4135]`` to ``u_word.high_q1``
                                                             of lane 0
``lmg_red_alu`` models      -383.5     -27,752.7  611.4      ``alu_req[4135]`` to the lane input
                                                             ``fmt[1]``
=========================== ========== ========== ========== =========================================

The worst setup slack at WC is the same both ways, and at BC the models are within 1.5 ps.
Hold slack is also the same (70.3 ps at WC and 27.2 ps at BC for ``lmg_replay``, 67.2 ps and
26.9 ps for ``lmg_red_alu``). The total negative slack is not comparable, because a model input
stands for every register it reaches and counts once.

The first pass alone gave -354.5 ps for ``lmg_replay``, 5.9 ps pessimistic from the input
driver counted twice, and -184.3 ps for ``lmg_red_alu``, 199 ps optimistic. In ``lmg_red_alu``
one input bit drives 257 lane pins without a buffer, and its edge reaches the lanes with a slew
of 1,095 ps, against 39.6 ps in the lane run. The first gate inside the lane then takes 206 ps
instead of a few tens. The second model of the lane, at that slew, carries it.

===================================== ============= =========== =============================================================
Step (design)                         Elapsed       Peak memory Notes
===================================== ============= =========== =============================================================
Leaf models, ``lmg_replay_nak_queue`` 10 s a corner 0.15 GB     2,782 cells
Leaf models, ``lmg_red_lane``         9 s a corner  0.16 GB     7,424 cells
Leaf models, ``lmg_tx_pack``          260 s (WC)    1.44 GB     302,357 cells and 2,495 input bits, 217 s in the model writer
Second leaf models, either design     6 s a corner  0.16 GB     ``lmg_replay_nak_queue`` or ``lmg_red_lane``
Models timing, ``lmg_replay``         7 s a pass    0.32 GB     One leaf instance
Models timing, ``lmg_red_alu``        22 s a pass   0.54 GB     96 leaf instances
Flat join, ``lmg_replay``             59 s          0.39 GB     Whole make target, with synthesis
Flat join, ``lmg_red_alu``            202 s         3.85 GB     Whole make target, with synthesis
===================================== ============= =========== =============================================================

The model writer runs one arrival search per input bit and visits every end point of the leaf
each time, so its time grows with input bits times the size of the leaf. The times are the
wall clock of one ``sta`` run at three threads, which ends its log
(``build/syn/logs/asap7/MODULE/VARIANT/leaf_timing_CORNER.log``).

The leaves of the tile that were synthesized when this was written went through the leaf
step (the rule ``build/syn/leaves/LEAF.models``) with the figures below, at WC. The BC run of
each leaf took about the same time and memory. Model is the time of the model writer, run the
whole ``sta`` run, and inside the worst setup slack in picoseconds inside the leaf. Every leaf
meets setup and hold inside at both corners. The ``lmg_apb_bridge`` row is from the run on
``1b1a668``, and the other rows predate the latest changes of some leaves.

===================== ======= ========== ========= ======= ========= ========= =========
Leaf                  Cells   Input bits Model (s) Run (s) Peak (GB) Inside WC Inside BC
===================== ======= ========== ========= ======= ========= ========= =========
``lmg_rx_order``      852,310 4,060      61        118     3.33      300.8     1,192.1
``lmg_red_ctx_table`` 470,853 12,427     559       640     2.58      1,205.2   1,673.8
``lmg_tx_pack``       302,357 2,495      217       260     1.44      679.6     1,423.1
``lmg_red_regs``      139,792 4,158      80        112     0.97      1,258.1   1,696.1
``lmg_red_gate``      106,181 28,825     262       271     0.92      1,008.3   1,574.9
``lmg_phy_adapt``     60,792  2,064      5         14      0.37      1,126.1   1,626.5
``lmg_fec`` (decoder) 45,844  1,028      116       121     0.32      1,287.2   1,709.6
``lmg_crc`` (checker) 40,223  1,028      38        45      0.30      1,485.7   1,803.3
``lmg_crc``           31,288  1,028      36        43      0.26      1,462.6   1,793.8
``lmg_regs``          21,497  482        3         6       0.24      1,388.2   1,761.3
``lmg_red_out``       17,617  5,452      33        36      0.23      1,208.5   1,666.6
``lmg_replay``        15,059  2,123      13        18      0.24      598.2     1,337.7
``lmg_red_stage_ram`` 13,363  1,093      7         10      0.21      1,405.6   1,742.2
``lmg_fec``           10,559  1,028      4         7       0.18      1,612.0   1,863.6
``lmg_red_lane``      7,424   71         3         9       0.16      608.0     1,390.6
``lmg_lsm``           1,292   191        1         4       0.14      1,229.8   1,678.7
``lmg_apb_bridge``    565     94         0         3       0.14      1,803.2   1,949.6
===================== ======= ========== ========= ======= ========= ========= =========

The last run of ``make synth`` was made on commit ``1b1a668``, with the final APB bridge and
the constraints that bound the bridge's crossing paths. Its leaves other than
``lmg_apb_bridge`` and their models were synthesized from an empty ``build/`` on commit
``b7ddd24`` and carried over, because the only RTL change between the two commits is the
bridge, which no other leaf holds. The bridge leaf, the glue, both passes and every second leaf
model were run on ``1b1a668``. The tile meets setup at both corners in its second pass (66.7 ps
at WC in the first).

=========== ============= ============ ============= ============
Corner      Setup WNS     Setup TNS    Hold WNS      Hold TNS
=========== ============= ============ ============= ============
WC          65.2 ps       0            48.6 ps       0
BC          743.8 ps      0            -1.5 ps       -10,669.1 ps
=========== ============= ============ ============= ============

The worst path at WC runs from ``ctx_ranks`` of ``lmg_red_regs`` into ``written_valid`` of
``lmg_red_ctx_table``. The next closest units are ``lmg_red_alu`` (133.7 ps, from a tag
register of one stage into the lanes of the next), ``lmg_rx_buffer`` (264.6 ps) and
``lmg_tx_pack`` (312.0 ps, ``ack_point`` from the replay unit). The worst path from ``pclk`` to
the core clocks runs from ``core_addr`` of the bridge through ``lmg_regs`` into ``reg_req`` of
``lmg_red_regs``, with 1,213.4 ps at WC and 1,677.2 ps at BC against its bound of one ``clk``
period. The paths from the core clocks to ``pclk`` lie inside the bridge leaf, where its own
run times them (see Constraints), so the tile report gives none above the leaves. The tile
holds 424 macros (136 ``fakeram7_256x256`` and 288 ``fakeram7_64x256``). The BC hold figure is
before clock tree synthesis and hold repair, and is given for information only. The run on
``1b1a668`` took 62 minutes beside a CI run, and its largest process, the binding of the leaf
netlists into the glue, peaked at 9.2 GB. The second timing pass took 132 s at 3.6 GB. A whole
run with every leaf synthesized took 139 minutes on commit ``aedc5ba``.

In that run every one of the 17 leaves has slow inputs, so every leaf gets a second model.

Gate-level simulation
~~~~~~~~~~~~~~~~~~~~~

``make gatesim`` simulates the synthesized netlist of each unit of ``GATESIM_UNITS`` in Icarus
Verilog. The list holds every unit of ``PNR_UNITS`` and ``lmg_red_ctx`` at 16 contexts, which
is too large to lay out (see Layout results). It first asks the flow for
``build/syn/results/asap7/UNIT/VARIANT/1_2_yosys.v``, which synthesizes the unit when the
netlist is missing or older than the RTL, and then compiles the netlist with the unit's
testbench from ``dv/gate/``, the standard-cell models of the platform and the macro models of
``syn/models/``. A variant has its own testbench (``tb_gate_crc_check``, ``tb_gate_fec_decode``
and ``tb_gate_red_ctx_small``), which sets the parameter only when it runs on the RTL, because
the netlist has it built in. The testbench of ``lmg_apb_bridge`` drives ``pclk`` and ``clk`` at
unrelated periods (24 ns and 10 ns). The run is zero-delay without SDF, so it checks function
and reset but not timing. The testbenches and their results are described in the test plan
(section Gate-level simulation).

The cell models are read unmodified from
``$(FLOW_HOME)/platforms/asap7/verilog/stdcell`` (the RVT files of the TT corner, whose
functions are those of every corner). Icarus 13 prints "sorry: ifnone with an edge-sensitive
path is not supported" for specify paths of the sequential cells. Those paths carry only
delays, so ``dv/gate/run.sh`` counts the message and fails on any other compile message. The
flip-flop models take their data from the delayed signals of their timing checks, which Icarus
joins to the cell pins when it ignores the checks.

The macro models of the platform are not used. ``fakeram7_64x256`` is a black box there, and
the models of ``fakeram7_256x256`` and ``fakeram7_2048x39`` stop Icarus with a syntax error at
the ``*>`` path of their specify block. They also write unlike the macro that the mapping
assumes, because a write ORs the data into the old word. The models in ``syn/models/`` write
the whole word and drive X on ``rd_out`` after every edge that is not a read, as described under
RAM mapping, so a netlist that relies on a held word reads X and fails its testbench.

The last run of ``make gatesim`` was made on commit ``b7ddd24`` of main from an empty
``build/``, so it synthesized every unit first. It was run as ``make -j2 gatesim NUM_CORES=2``
beside a whole-tile synthesis and a layout, took 19.5 minutes, and no process went above
2.7 GB. Every unit passed with the macro models that drive X. ``make gatesim-rtl`` then passed
for the same 13 testbenches on the RTL. ``lmg_apb_bridge`` changed after that run and was run
again on commit ``7a359e8``, on the netlist of its layout (``make gatesim-lmg_apb_bridge`` and
``make gatesim-rtl GATESIM_UNITS=lmg_apb_bridge``, both PASS), and its row gives that run. The
table gives the cells of each netlist and the time
and peak of its synthesis, from the flow's log. Note that ``tb_gate_red_out`` sends FP32 beats
only, so the checksum count of ``lmg_red_out`` is not exercised at gate level.

=========================== =================== ========= ======== ======
Unit (``make gatesim-X``)   Cells and macros    Synthesis Peak     Result
=========================== =================== ========= ======== ======
``lmg_lsm``                 1,362               5 s       165 MB   PASS
``lmg_phy_adapt``           62,774              103 s     271 MB   PASS
``lmg_crc``                 31,164              115 s     220 MB   PASS
``lmg_crc_check``           40,376              100 s     229 MB   PASS
``lmg_fec``                 10,501              20 s      188 MB   PASS
``lmg_fec_decode``          45,844              51 s      248 MB   PASS
``lmg_replay``              13,972 and 8        40 s      198 MB   PASS
``lmg_red_out``             17,294              29 s      186 MB   PASS
``lmg_red_lane``            7,424               20 s      199 MB   PASS
``lmg_rx_unpack``           15,940              37 s      212 MB   PASS
``lmg_regs``                21,668              60 s      267 MB   PASS
``lmg_apb_bridge``          565                 3 s       162 MB   PASS
``lmg_red_ctx_small``       245,256 and 40      763 s     1.3 GB   PASS
=========================== =================== ========= ======== ======

The whole tile is not simulated at gate level, because it is too large for Icarus. Its joined
netlist will hold at least 5.3 million cells (see Bottom-up run of the tile), and the top-level
test runs two tiles. For the 31,164 cells of ``lmg_crc`` (``make gatesim-lmg_crc``) the
compiler peaked at 354 MB and the simulator at 134 MB, about 11 KB and 4 KB per cell. At that
rate one tile needs about 60 GB to compile and 23 GB to run, more than this machine has
(24 GB), and Icarus runs on one thread. ``make synth`` also leaves the tile as the glue and
the leaf netlists, timed with leaf models, and does not join them.

Top-level tests with unit netlists
""""""""""""""""""""""""""""""""""

Because the tile does not fit in memory at gate level, ``make gatesim-top`` puts the netlists
of seven small units in place of their RTL in port 0 of tile A of the top-level testbench and
runs the tests of ``GATETOP_TESTS`` (``smoke`` and ``burst12``) there. The other three ports of
tile A and the whole of tile B stay on the RTL. Every flit of port 0 therefore crosses the
netlists on one side of the link and the RTL on the other.

=============================== =================== ================ ==========================
Unit                            Netlist             Instance         Cells
=============================== =================== ================ ==========================
``lmg_lsm``                     ``base``            ``u_lsm``        1,292
``lmg_phy_adapt``               ``base``            ``u_phy_adapt``  61,397
``lmg_crc``, ``Check`` 0        ``base``            ``u_crc_gen``    31,164
``lmg_crc``, ``Check`` 1        ``check``           ``u_crc_chk``    40,376
``lmg_fec``, ``Decode`` 0       ``base``            ``u_fec_enc``    10,501
``lmg_fec``, ``Decode`` 1       ``decode``          ``u_fec_dec``    45,844
``lmg_replay``                  ``base``            ``u_replay``     13,964 and 8 macros
=============================== =================== ================ ==========================

The netlists are those of the leaf runs of the bottom-up synthesis (``build/syn/leaves/``,
copied from ``build/syn/results/asap7/UNIT/VARIANT/1_2_yosys.v``), and the target synthesizes
a unit first when its netlist is missing or older than the RTL. ``dv/gate/gatetop.sh`` then
writes into ``build/gatetop/`` a flattened copy of each netlist (see below) whose module name
carries the suffix ``_gate``, so that it cannot clash with the RTL module of the same name. It also writes a copy
of ``lmg_port`` that instantiates these modules, a copy of ``lmg_tile`` whose port 0 is that
copy and a copy of ``tb_top.sv`` whose tile A is that tile. Nothing in ``rtl/`` changes. The
netlist ports are flat vectors where the RTL has packed structs, and they are connected by
name. The target fails when Verilator reports a width difference on any of them.

Verilator 5.052 reads the cell models of ``ASAP7_CELL_MODELS``, but it does not simulate
them correctly. A flip-flop with asynchronous set and reset (``DFFASRHQNx1``) takes the new
value of the flip-flop that feeds it on the same clock edge, and the ``lmg_crc`` netlist then
fails its own unit testbench with every half one cycle early. ``dv/gate/gatetop.sh`` therefore
expands every cell into plain logic and flip-flops with Yosys, from the functions in the
Liberty files of the platform (``read_liberty -ignore_miss_func``, then ``flatten``), and
keeps the macros as instances of the models in ``syn/models/``. It then removes the wires of
the cell pins and the unused second flip-flop of each ``DFFASRHQNx1`` (``opt_clean -purge``),
which leaves the logic unchanged. This step cut the expanded ``lmg_phy_adapt`` netlist from
373,154 assignments and 24,198 flip-flop blocks to 101,599 and 12,099, and a Verilator build of
that netlist alone from 1.9 GB and 92 s to 0.6 GB and 35 s. Expanded and trimmed in this way,
each of the seven netlists passes its unit testbench from ``dv/gate/`` in Verilator. That check
was run by hand with ``dv/gate/run.sh rtl`` on the netlist renamed to its RTL module, and no
make target runs it. The run is zero-delay. The testbench is built with the flags of
``make top-bin-default`` and runs with ``+verilator+rand+reset+2``, so a flip-flop of a
netlist starts at a random value like any register of the RTL. Verilator has no X, so this
run checks behaviour and not X propagation, which the unit testbenches in Icarus check.

A netlist keeps none of the internal names that the testbench probes. In port 0 of tile A the
link state is read from the port's link control, which carries the same state, and the replay
probes (unacknowledged flits and the cause of a go-back-N pass) read zero. The tests that check
those probes (``lsm_resync_timeout``, ``corner_gbn_queue_full`` and
``corner_nak_third_replay``) are therefore not run in this build. The covergroups of the
testbench are bound to tile B only. You can choose other tests or fewer netlists on the
command line::

   make gatesim-top
   make gatesim-top GATETOP_LEAVES="lmg_crc lmg_crc/check" GATETOP_TESTS=smoke

``make gatesim-top`` synthesizes the leaves first. When you already have their netlists, for
example from a finished ``make synth`` in another work tree, give that folder instead and
no leaf is synthesized again::

   make gatesim-top GATETOP_NETLISTS=/path/to/build/syn/leaves TOP_JOBS=4

The table gives the last run, on commit ``aedc5ba`` of main, which has the aligned flag check
of the lane lock. It used the netlists that ``make gatesim`` had synthesized in the same work
tree, so no leaf was synthesized again, and the cell counts above are those of these netlists.
It ran beside a layout, a whole-tile synthesis, another top-level testbench build and other
jobs on an eight-core machine with 24 GB, at a load average near 20, and the build took 28.5
min where the earlier run took 16.9 min. The peak is the sum of the resident memory of every
process of the build, sampled every 5 s, and the largest single process reached 3.4 GB. The
peak was reached in the first Verilator pass, which elaborates the whole testbench before the
hierarchical block and the C++ compile start. The logs of both tests match the RTL logs of the
same tests and seed in the last ``make ci`` run (commit ``aec62ac``, whose RTL and testbench
are those of ``aedc5ba``) line for line, with the same cycle on every line. Only the file name
of the testbench and the wall-clock and memory lines of Verilator differ.

=============================================== ========= =========== ========================
Step                                            Time      Peak memory Result
=============================================== ========= =========== ========================
``make gatesim-top-build TOP_JOBS=4``           28.5 min  10.7 GB     Built, no width
                                                                      difference on a
                                                                      netlist port
``smoke``                                       6 s       0.24 GB     Pass, 32 messages
                                                                      delivered
``burst12``                                     13 s      0.24 GB     Pass, 12 flits
                                                                      destroyed, 12 NAKs,
                                                                      one go-back-N pass
=============================================== ========= =========== ========================

``make gatesim-top`` was run again on commit ``f4abf62``, with the restart acknowledge of
training in the netlists of ``lmg_lsm`` and ``lmg_phy_adapt``. Both tests passed, and build
and runs took 12 minutes in all with a warm compiler cache. The summed memory was not sampled
in that run.

Build under the top-level build lock only with at least 12 GB available. An earlier build
without the trimming step was killed with signal 9 after its first Verilator pass had
allocated 7.5 GB.

Constraints
-----------

==================== ================================================================
Item                 Value
==================== ================================================================
``clk``              2,083 ps (480 MHz)
``pclk``             5,000 ps (200 MHz), in ``lmg_tile`` and ``lmg_apb_bridge``
``clk_port``         2,083 ps, virtual, the reference of the core port delays
Input delay          30 % of the period (maximum), 5 % (minimum)
Output delay         30 % of the period (maximum), -20 ps (minimum, a 20 ps hold
                     time outside)
Input drive          ``BUFx2_ASAP7_75t_R``
Output load          4 fF
==================== ================================================================

APB ports (``apb_req``, ``apb_rsp`` and ``presetn``) are timed against ``pclk``, every other
port against ``clk_port``. The requirements give no APB clock, so 200 MHz is an assumption that
you can change at the top of the constraints.

``clk_port`` has the period of ``clk`` and, as source latency, the earliest clock arrival at a
register or macro clock pin of the unit after clock tree synthesis. In a layout of a unit alone
the ports therefore see the clock as the registers of the tile on the same tree would. No
output path gains from this reference, because every sink of the unit is clocked at that
arrival or later. ``clk`` gets the same value as ideal latency, so timing before clock tree
synthesis is unchanged. The port delays stay at 30 % and 5 % of the period in and at 30 % of
the period and -20 ps out.

The latency is set per unit in ``syn/config.mk``, in picoseconds, as
``LMG_PORT_LATENCY_MODULE/VARIANT`` (``LMG_PORT_LATENCY_lmg_fec/decode`` for the ``lmg_fec``
decoder, the variant ``base`` for a unit without one). A layout of a unit without a value
stops with an error. You take the value from a run of the same unit that stops after clock
tree synthesis without timing repair, and read the earliest arrival with
``report_clock_latency`` in OpenROAD on the clock tree database of that run. For the
``lmg_fec`` decoder the run is, from the root of the repository::

   make -f $FLOW_HOME/Makefile DESIGN_CONFIG=syn/config.mk DESIGN_NAME=lmg_fec \
     FLOW_VARIANT=decode VERILOG_TOP_PARAMS="Decode 1" \
     LMG_LAYOUT=1 LMG_PORT_LATENCY=0 SKIP_CTS_REPAIR_TIMING=1 cts

The commit of each measurement is given beside its value in ``syn/config.mk``. The earliest
arrival is the smaller at BC, and its whole picoseconds are the value set, so that no output
path gains at either corner. A unit whose RTL or floorplan changes after its measurement is
measured again before its next layout. The values of ``lmg_lsm``, ``lmg_crc``, ``lmg_regs``,
``lmg_apb_bridge`` and ``lmg_red_lane`` are those of their passing layouts. Every other value was
measured on the RTL of commit ``4bef01e``, which the later layout commits share. The earlier
values of ``lmg_replay``, the ``lmg_fec`` encoder and decoder, the ``lmg_crc`` checker,
``lmg_rx_unpack`` and ``lmg_red_out`` were about 1.8 to 3.4 times these and are no longer
used.

=================================== ============ ============ ================================
Unit                                Earliest, BC Earliest, WC Value in ``syn/config.mk`` (ps)
=================================== ============ ============ ================================
``lmg_lsm``                         58.3         109.3        58
``lmg_phy_adapt``                   290.4        436.1        290
``lmg_crc``                         86.3         156.9        86
``lmg_crc`` checker                 90.0         162.5        89
``lmg_fec`` encoder                 66.5         120.6        66
``lmg_fec`` decoder                 105.8        191.9        105
``lmg_replay`` (at a RAM macro)     80.4         148.2        80
``lmg_tx_credit``                   39.5         75.0         39
``lmg_tx_result``                   66.9         121.4        66
``lmg_tx_arbiter``                  88.9         161.2        88
``lmg_rx_reorder`` (at a RAM macro) 131.0        243.0        131
``lmg_rx_unpack``                   89.3         161.5        89
``lmg_rx_deliver``                  87.9         159.4        87
``lmg_red_out``                     88.5         160.2        88
``lmg_red_lane``                    82.4         136.8        82
``lmg_red_ctx_checksum``            33.9         63.6         33
``lmg_red_ctx_assemble``            73.5         132.0        73
``lmg_red_regs``, 16 contexts       68.3         124.1        68
``lmg_red_ctx_table``, 16 contexts  74.8         134.2        74
``lmg_red_stage_ram``, 16 contexts  118.8        218.8        118
``lmg_regs``                        75.2         134.7        75
``lmg_apb_bridge``                  35.1         66.7         35
``lmg_sec_regs``                    53.1         96.1         53
``lmg_sec_ghash_mul``               58.2         103.6        58
=================================== ============ ============ ================================

``lmg_sec_aes_round`` has no register, so it has no clock tree and its value is 0. Its paths
run from input to output and carry both port delays.

Note that one value serves both corners, while the clock of ``lmg_phy_adapt`` reaches its
registers 146 ps later at WC than at BC. At WC its input-fed registers therefore see their
input data up to 146 ps earlier, relative to their clock, than a register of the tile on the
same tree would, and hold repair buffers them for that.

``make synth`` and the leaf timing models leave the latency at 0, because there the tile is
timed as a whole. ``make pnr`` removes the synthesis database of a unit (``1_synth.*``) before
each layout, so that the flow reads the constraints again with the unit's value.

The constraints have these exceptions, all in designs that have ``pclk`` (the tile and
``lmg_apb_bridge``):

- The only crossing between ``pclk`` and the core clocks is the APB bridge. The inputs of its
  request and acknowledge synchronizers (the first flop of ``u_req_sync`` and ``u_ack_sync``)
  are false paths. The constraints stop with an error if they do not find both in
  ``lmg_apb_bridge``.
- Every other path from ``pclk`` to ``clk`` or ``clk_port`` has a maximum delay of one ``clk``
  period, and every other path from the core clocks to ``pclk`` one ``pclk`` period, both with
  ``-ignore_clock_latency``. These are the held request fields, which the register files sample
  at the third ``clk`` edge after the request level rises, and the held answer, which the APB
  side takes at the third ``pclk`` edge after the acknowledge rises. Hold is not checked
  between the clocks, because both are held stable for the whole handshake.
- ``rst_n`` and ``presetn`` are false paths. They reach the logic through ``lmg_reset_sync``,
  which passes assertion through at once and releases from its second flop, timed on its own
  clock. The bridge also reads the core reset as data, where its assertion is not timed
  either.

``syn/timing.tcl`` and ``syn/timing_models.tcl`` write the worst setup slack of each direction
as ``crossing:`` lines in the report, and ``syn/check_timing.py`` fails when one is missing
or does not parse. In the layout of ``lmg_apb_bridge`` on commit ``7a359e8`` the worst path
from ``pclk`` to ``clk_port`` (a held field to its output port, which the output delay also
loads) has 1,294.0 ps at WC and 1,386.3 ps at BC, and the worst path from ``clk`` to ``pclk``
(the held answer into the APB response) 4,796.8 ps at WC and 4,904.9 ps at BC. In the tile the fields go on through ``lmg_regs`` into ``lmg_red_regs`` and
``lmg_sec_regs``, and the worst of these paths in ``make synth`` has 1,213.4 ps at WC (see
Bottom-up run of the tile).

RAM mapping
-----------

Every RAM goes through ``lmg_ram_1p``. The flow refuses arrays over 4,096 bits, so when
``LMG_ASAP7_MACROS`` is defined (``syn/config.mk`` does this) the wrapper places a larger array
onto the ASAP7 fakeram macros through ``lmg_ram_macro``. Smaller arrays, and every other
build, keep the behavioural array. Lint, simulation, ``make elab`` and the formal proofs never
see the macros.

``lmg_ram_macro`` tiles one macro shape in rows (address) and columns (data). It chooses the
shape with the fewest macros and, among equals, the smallest one. Write data is padded with
zeros to whole columns, and a registered row select picks the read data when there is more
than one row.

===================== =============== ================ ========
Array                 Depth x width   Macro            Macros
===================== =============== ================ ========
Replay RAM            256 x 1863      fakeram7_256x256 8
Reorder RAM bank (2)  128 x 1863      fakeram7_256x256 8
Receive buffer bank   64 x 2080       fakeram7_64x256  9
Staging bank          128 x 1057      fakeram7_256x256 5
===================== =============== ================ ========

Each reorder and receive buffer RAM is split into two banks, so that a read and a write can
meet in one cycle. A port therefore holds 96 macros (replay, two reorder banks and two banks for
each of four receive buffers), and the tile 384 plus 40 for the staging banks of the reduction
engine. Each reorder bank uses half the words of its macros, so the split costs eight macros per
port there. A receive buffer bank fits the smaller macro, and the split costs 9 macros per VC and
about a tenth more macro area.

The macros are one-port with no write mask. ``lmg_ram_macro`` drives ``ce_in`` with the
request and ``we_in`` with the write enable. On every mapping the wrapper guarantees the read
word only in the cycle after the read. After a write or an idle cycle its output is undefined,
and a write returns no data. The fakeram macros promise no more, because their Liberty arc from
``clk`` to ``rd_out`` has no enable, and the platform's own model returns X while ``ce_in`` is
low and the old word during a write. A unit that needs a word for longer keeps it in a
register, as the stream register of ``lmg_sec_rx`` does.

The simulation models of the three shapes used are in ``syn/models/``. They drive X on
``rd_out`` after every edge that is not a read, and so does the behavioural array of
``lmg_ram_1p`` in simulation (in synthesis its flops hold the word). Verilator has two states,
and ``--x-assign unique`` turns each X into a random value, so a unit that relies on a held word
reads a wrong one and fails its test. The testbench ``tb_ram_macro`` (``dv/unit/ram_macro``)
checks the tiling against a reference array at the depths and widths of the design and at
row-tiled shapes, checks the behavioural array in the same way, and checks that the output
does not hold its word after writes and idle cycles. The same models serve for simulation of a
synthesized or routed netlist.

Results
-------

The figures below were measured with ``make synth-UNIT`` (flow synthesis,
``syn/timing.tcl`` and ``syn/check_timing.py``), each unit flat unless said otherwise. Cells
include the macros, and area is taken from the cell and macro outlines. Slack is the worst
setup slack in picoseconds. No unit listed has negative total slack at WC except where shown.

=============================== ======= ====== ========== ========== ========== ==========
Unit (make target)              Cells   Macros Area (um2) Setup WC   TNS WC     Setup BC
=============================== ======= ====== ========== ========== ========== ==========
``lmg_tx_pack``                 296,898 0      38,179     229.3      0          735.3
``lmg_replay``                  13,972  8      24,555     319.9      0          698.8
``lmg_replay`` (hierarchical)   15,437  8      24,658     97.2       0          646.5
``lmg_fec`` (decoder)           45,844  0      7,083      655.0      0          1,071.2
``lmg_crc`` (checker)           40,223  0      6,189      798.6      0          1,136.4
``lmg_phy_adapt``               60,792  0      9,218      979.5      0          1,227.7
``lmg_red_out``                 17,617  0      2,730      443.3      0          651.0
``lmg_red_lane``                7,424   0      930        274.6      0          891.1
``lmg_red_stage``               244,333 0      31,461     -19.9      -73.6      747.3
``lmg_rx_order`` (half-flit)    634,222 44     192,332    -605.1     -43,494.5  462.8
``lmg_rx_order``                852,518 88     249,182    56.0       0          517.9
``lmg_rx_unpack``               15,940  0      2,562      297.4      0          900.4
``lmg_regs``                    21,668  0      2,935      749.3      0          793.9
``lmg_apb_bridge``              565     0      89         1,269.7    0          1,369.5
``lmg_red_ctx`` (16 contexts)   245,256 40     142,563    173.3      0          841.3
``lmg_sec_aes_pipe``            140,753 0      15,108     330.8      0          915.2
``lmg_sec_ghash``               310,237 0      38,989     878.6      0          1,184.0
=============================== ======= ====== ========== ========== ========== ==========

The decoder and checker were run with ``FLOW_VARIANT=decode VERILOG_TOP_PARAMS="Decode 1"`` and
``FLOW_VARIANT=check VERILOG_TOP_PARAMS="Check 1"``, and ``lmg_red_ctx`` with
``FLOW_VARIANT=small VERILOG_TOP_PARAMS="Cfg lmg_pkg::LmgCfgSmall"``. The hierarchical
``lmg_replay`` row keeps ``lmg_replay_nak_queue`` as a module, as ``make synth`` does in the
tile. ``lmg_red_ctx`` at 16 contexts has 76.1 ps of hold slack at WC.

The ``lmg_tx_pack`` row was measured before the transmit gearbox began to load only an empty
flit register. Run alone after that change, the unit meets setup at WC by 102.2 ps, on a path
from the input ``ack_point`` into the credit check.

=============================== ===============================================================
Unit                            Worst setup path at WC
=============================== ===============================================================
``lmg_tx_pack``                 Input ``ack_point`` to ``u_credit.start_ok_q``
``lmg_replay``                  Input ``rx_ctl`` through the NAK queue to its ``entry_q``
``lmg_replay`` (hierarchical)   Input ``rx_ctl`` through the NAK queue to its ``entry_q``
``lmg_fec`` (decoder)           Input ``in_half`` through 18 cells to a register that synthesis
                                left unnamed
``lmg_crc`` (checker)           Input ``in_half`` to ``s1_partial``
``lmg_phy_adapt``               Input ``phy_ctl`` to ``u_lock.align_skew``
``lmg_red_out``                 Input ``ctx_enable`` to output ``residue_event``
``lmg_red_lane``                Input ``op`` to ``u_word.high_q1`` of the integer lane
``lmg_red_stage``               Input ``tag_in`` (the operation) through its fan-out to the 32
                                lanes to ``g_lane[9].u_lane.u_word.high_q1``
``lmg_rx_order`` (half-flit)    Input ``plain_valid`` through 47 cells to ``u_unpack.out_done``
``lmg_rx_order``                Input ``rx_flit`` through 33 cells to the NAK frontier
                                ``u_reorder.frontier_q``
``lmg_rx_unpack``               Input ``in_body`` (the VC of slot 10) to ``room_q``
``lmg_regs``                    Input ``core_addr`` through the window decode to output
                                ``red_reg_req.valid``
``lmg_apb_bridge``              Input ``core_done`` to ``core_rdata_hold``
``lmg_red_ctx`` (16 contexts)   Input ``engine_mode`` to ``discard_count`` of the assembly of
                                port 1
``lmg_sec_aes_pipe``            Input ``in_slot`` through the key select, whitening, the
                                first round and the S-boxes of the second round (23 cells)
``lmg_sec_ghash``               ``g_mul[4].u_mul.partial_q`` through the slice alignment, the
                                reduction and the sum of the eight products to output ``hash``
                                (9 cells)
=============================== ===============================================================

Every worst path above except that of ``lmg_sec_ghash`` starts at a port and so carries the 30
% input delay (625 ps). That of ``lmg_regs`` also ends at a port and carries the 30 % output
delay as well. In the tile these paths start at a register. The worst path of ``lmg_sec_ghash``
ends at a port and carries the 30 % output delay instead.

``lmg_red_lane`` is one 32-bit lane of the reduction ALU (an FP32 adder, two BF16 adders and
the integer lane, all five stages deep). ``lmg_red_stage`` holds 32 lanes and the result
select, and ``lmg_red_alu`` holds three stages. ``lmg_red_alu`` has not been synthesized whole
(see below). The path from the result select of one stage into the lanes of the next is not
covered by either run, because in both runs the lane inputs are ports.

``lmg_red_stage`` misses at WC by 19.9 ps (TNS -73.6 ps). The five worst end points are bits
of ``u_word.high_q1`` in three lanes, which hold the high half of the sum or compare in the
first stage of the integer lane. The operation bit of ``tag_in`` passes six buffer and inverter
levels (about 275 ps) to reach the 32 lanes, and then selects the order keys of the compare
ahead of the two 16-bit adders. The first run measured -103.4 ps (TNS -6,409.1 ps, 242,541
cells, 31,320 um2, 701.5 ps at BC) on the same path, where the high half was summed after the
carry of the low half. The integer lane now forms the high half for both carries and selects it
by the low carry, which gives the figures above and lifts ``lmg_red_lane`` from 242.3 ps to
274.6 ps. In the tile, ``tag_in`` of each stage comes from a register (the issue register of
the gate for the first stage, the tag pipe of the stage before for the others), so this path
does not carry the 625 ps input delay there. The run took 18 minutes (10 of them in ABC
mapping) and peaked at about 5 GB.

``lmg_sec_aes_pipe`` is one of the eight AES-256 pipelines of a key stream (14 rounds, one per
stage, 224 S-boxes). Each half of ``lmg_sec`` holds one key stream, so a port holds 16 such
pipelines. Note that synthesis reads each S-box table as a ROM and moves the state register
in front of it behind the table lookup, so 13 of the 14 stage registers sit after the S-boxes
of the next round (their names end in ``u_sbox.out_byte``). A stage of the netlist is
therefore MixColumns and the key of one round followed by the S-boxes of the next. The run
took 12 minutes and peaked at 1.0 GB.

``lmg_sec_ghash`` holds the eight GHASH multipliers of one half. Each multiplier registers
four carry-less slice products in its first stage, and the second stage aligns and reduces
them. The worst path runs from a slice product register through that second stage and the sum
of the eight products to ``hash``. The paths from the inputs through the power select into the
first stage have more slack. The run took 16 minutes (14 of them in ABC mapping) and peaked at
1.2 GB.

``lmg_sec`` as a whole (one port) is too large for one run, so it is synthesized bottom-up
with ``lmg_sec_aes_pipe`` and ``lmg_sec_ghash`` as its leaves (``SYN_LEAVES_lmg_sec``) and
timed with leaf models (``make synth-models-lmg_sec``). Each half holds eight pipelines and
one GHASH block, so the unit holds 16 and 2 leaf instances. The glue holds the key schedule,
the register block, the control and collection of both key streams, the transmit stages, the
receive stream store and the tag check. The stream store of the receive stage is two banks of
16 streams of 1,792 bits, and each bank maps to seven ``fakeram7_64x256`` macros. The report
lists the leaf instances of each half as units.

=============================== ========= ========= ========== ====== ========== ======================================
Part of ``lmg_sec``             Instances Cells     Area (um2) Macros Setup WC   Worst path at WC
=============================== ========= ========= ========== ====== ========== ======================================
Transmit AES pipelines          8         1,126,024 120,862.4  0      502.6      Lane assignment register
                                                                                 ``meta_q`` to ``in_slot`` of a pipeline
Receive AES pipelines           8         1,126,024 120,862.4  0      488.1      Lane assignment register
                                                                                 ``meta_q`` to ``in_slot`` of a pipeline
Transmit GHASH                  1         310,237   38,989.2   0      351.3      Input ``tx_out_ready`` to ``powers``
Receive GHASH                   1         310,237   38,989.2   0      598.7      Input ``rx_half`` to ``powers``
Glue                            1         260,475   58,392.8   14     307.5      Input ``stage_valid`` to output
                                                                                 ``stage_ready``
Whole unit                                3,132,997 378,096.0  14     307.5
=============================== ========= ========= ========== ====== ========== ======================================

=========== ============= ============ ============= ============
Corner      Setup WNS     Setup TNS    Hold WNS      Hold TNS
=========== ============= ============ ============= ============
WC          307.5 ps      0            71.7 ps       0
BC          583.3 ps      0            20.7 ps       0
=========== ============= ============ ============= ============

These figures are of the RTL at commit ``03deab3``. Both leaves meet inside at both corners
(``lmg_sec_aes_pipe`` 1,223.1 ps at WC and 1,673.8 ps at BC, ``lmg_sec_ghash`` 1,531.0 ps and
1,821.3 ps), so the worst paths cross a leaf boundary or lie in the glue. The first pass gave
the same 307.5 ps at WC. Both leaves have inputs that switch more slowly in the unit than in
their own runs, so both got a second model, and the second pass then counted no slow input.
The BC hold figure is before clock tree synthesis and hold repair, and is given for information
only.

The unit meets setup at both corners. The worst path at WC runs from the input ``stage_valid``
through the index of the offered stream (the head of the store plus the flits under check) and
the slot select of the store to the output ``stage_ready``. It carries the 30 % input delay and
the 30 % output delay (625 ps each) and 11 cells and 526 ps of glue between them.

Two earlier states of the RTL were measured with the same target. Before the key stream
registered its lane assignment, the unit missed at WC by 247.7 ps (TNS -35,541.9 ps, BC
585.1 ps), on 272 paths from the inputs ``stage_valid`` and ``link`` through the flush and slot
request of the receive stage into ``in_slot``, ``in_block`` and ``enable`` of the receive
pipelines. With the lane assignment register (commit ``aedc5ba``) the unit met at WC by 95.6 ps
(TNS 0, hold 71.9 ps, BC 577.8 ps, 3,132,960 cells). The worst path then ran from the
re-initialization bit of ``link`` through the flush of the transmit stage and the ready of its
keystream queue to ``enable`` of the eight transmit pipelines, 10 cells and 459 ps of glue
against a model that requires ``enable`` 903 ps before the clock edge. The transmit queue now
forms that ready without the flush (see the security design note), which gives the figures
above.

``make synth-models-lmg_sec`` took 22 minutes (1,337 s) at two threads on a shared machine,
with a peak of 2.5 GB (2,517,924 KB) in the elaboration of the glue. The leaf RTL had not
changed since the run at commit ``aedc5ba``, so the leaf netlists of that run were reused and
not synthesized again, and their first timing models were kept. That run synthesized both
leaves again, and their netlists came out identical to those made before. It took 45 minutes
(2,691 s) with the same peak.

=============================================== ============== ===========
Step                                            Elapsed        Peak memory
=============================================== ============== ===========
Leaf ``lmg_sec_aes_pipe`` (synthesis)           17.5 min       0.63 GB
Leaf ``lmg_sec_ghash`` (synthesis)              20.7 min       1.15 GB
Glue, elaboration and binding of the leaves     47 s           2.52 GB
Glue, synthesis                                 8.7 min        1.15 GB
Models timing, first and second pass            64 s and 69 s  1.73 GB
Second leaf models, ``lmg_sec_aes_pipe``        306 s (WC),    0.79 GB
                                                320 s (BC)
Second leaf models, ``lmg_sec_ghash``           252 s (WC),    1.07 GB
                                                332 s (BC)
=============================================== ============== ===========

The leaf syntheses are those of the run at commit ``aedc5ba`` and ran beside each other, as did
the two second models. The first leaf models took 156 s to 297 s per corner and peaked at
1.18 GB when they were made.

``lmg_rx_order`` first missed at WC by 605.1 ps with an unpacker that took half a flit per
cycle (the half-flit row). The five worst end points were bits of ``u_unpack.out_done``, all
reached from the input ``plain_valid``, and the total negative slack showed that many more end
points failed. That run took 32 minutes (25 of them in ABC) and peaked at 3.3 GB. The unpacker
framed the slots one after another, so the open state, message length and granule counts of a
VC passed through every slot in the cycle in which the flit arrived, and the whole-flit
unpacker doubled that chain. A run of the whole-flit unpacker before the change below was
stopped after 48 minutes, still in ABC, so that design has no figure.

The unpacker now frames every slot of a flit at once. A prefix scan gives each slot the state
after the nearest start or end below it on its VC, the length limit is checked against the room
left in the open message, and the number of closed messages follows from the starts and the open
state before and after the flit. Places, counts, drops and the message boundary are counted
from the registered framing in the next cycle, where the receive buffers use them, so the
receive latency is unchanged. The unpacker run alone (``make synth-lmg_rx_unpack``) then met
setup at WC by 244.1 ps, with its worst path at ``out_done``, in 2 minutes at a 0.4 GB peak.
On the current RTL it meets by 297.4 ps (the row above).

With it, ``lmg_rx_order`` met setup at WC by 0.4 ps. That run took 50 minutes and peaked at
4.5 GB. After the reorder unit began to present held flits back to back under the in-order
check, the unit missed by 120.0 ps (TNS -1,238.0 ps) on paths from the input
``check_enable`` through the unpacker input select into ``out_done``. The input carried the
30 % input delay in the unit run, although ``lmg_port`` tied it to ``Cfg.EnableSec``.

The in-order check is now the parameter ``Sec`` of ``lmg_rx_order`` and ``lmg_rx_reorder``,
so the select is elaborated. ``make synth-lmg_rx_order`` elaborates ``Sec`` at 0, as in the
default and link builds, and meets setup at WC by 56.0 ps with no negative slack (the row
above). Its worst path runs from the input ``rx_flit`` through the window check and the NAK
frontier walk (33 cells) into ``u_reorder.frontier_q``. The three next end points are bits of
``u_unpack.out_done`` (65.3 ps and more). The unit holds 88 macros because its reorder and
receive buffer RAMs are banked. The run took 45 minutes with ``NUM_CORES=2`` and peaked at
3.1 GB.

With ``Sec`` set, as in the security build (``make synth-lmg_rx_order FLOW_VARIANT=sec
VERILOG_TOP_PARAMS="Sec 1"``, RTL of commit ``aedc5ba``), the unit misses setup at WC by
49.0 ps (TNS -77.0 ps, hold 74.2 ps) and meets at BC by 442.3 ps (hold 27.2 ps), with
851,057 cells and the same 88 macros. Its worst path runs from the input ``plain_body``, which
carries the 30 % input delay, into ``u_unpack.out_done``. In the tile that input comes from the
register ``plain_q`` of ``lmg_sec_rx``. The run took 47 minutes and peaked at 4.5 GB. This
is the first measurement of this variant, and the path has not been changed since.

``lmg_phy_adapt`` first measured -1,794.4 ps (TNS -91,800.1 ps). The training word check
formed its CRC-32 with the serial loop of its definition, which synthesized to a chain of
about 60 XOR gates from the lane input register through the deskew to ``out_valid``. The CRC
is now formed as one XOR tree per bit from masks that the package derives from the serial
form at elaboration, which gives the 979.5 ps above.

Layout results
~~~~~~~~~~~~~~

``make pnr`` lays out every unit of ``PNR_UNITS`` flat and alone, ``PNR_JOBS`` (1) at a time,
with ``make -k``, so that a failing layout does not stop the others. It then checks the report
of every unit with ``syn/check_timing.py`` and prints one ``pnr: UNIT PASS`` or ``pnr: UNIT
FAILED`` line each. The target fails when any unit failed or left no complete report, and each
layout removes its old report before it starts. ``make pnr-UNIT`` lays out one unit (a leaf
``module/variant`` is named ``module_variant``, for example ``make pnr-lmg_crc_check``).

Units of up to about 40,000 cells after synthesis are laid out whole with the parameters they
have in the tile. The four units that are larger are laid out part by part, each part alone,
and the context unit at 16 contexts (``LmgCfgSmall``), as the table shows. Parts that are still
far too large for the flow on this machine are not in ``PNR_UNITS`` and are listed further down.

======================= ===========================================================================
Unit                    Laid out by ``make pnr`` as
======================= ===========================================================================
``lmg_phy_adapt``       Whole
``lmg_lsm``             Whole
``lmg_crc``             Generator and checker (``lmg_crc``, ``lmg_crc/check``)
``lmg_fec``             Encoder and decoder (``lmg_fec``, ``lmg_fec/decode``)
``lmg_replay``          Whole, with its 8 RAM macros
``lmg_tx_pack``         ``lmg_tx_credit``, ``lmg_tx_result``, ``lmg_tx_arbiter``
``lmg_rx_order``        ``lmg_rx_reorder`` (16 RAM macros), ``lmg_rx_unpack``, ``lmg_rx_deliver``
``lmg_red_ctx``         At 16 contexts: ``lmg_red_ctx_checksum``, ``lmg_red_ctx_assemble``,
                        ``lmg_red_regs/small``, ``lmg_red_ctx_table/small``,
                        ``lmg_red_stage_ram/small`` (10 RAM macros)
``lmg_red_alu``         ``lmg_red_lane`` (one of its 96 lanes)
``lmg_red_out``         Whole, at 256 contexts
Register block          ``lmg_regs``, ``lmg_apb_bridge`` (with both clocks)
``lmg_sec``             ``lmg_sec_regs``, ``lmg_sec_aes_round``, ``lmg_sec_ghash_mul``
======================= ===========================================================================

The flow places the core at 35 % utilization, except where ``syn/config.mk`` gives a die for the
pins. At two tracks per pin on M4 and M5 (48 nm pitch) a pin needs about 0.096 um of die edge.
``lmg_red_out`` (5,452 pins) and ``lmg_rx_deliver`` (5,297 pins) therefore get a 170 um square
die, ``lmg_rx_unpack`` (4,806 pins) a 150 um die and ``lmg_tx_arbiter`` (6,240 pins) a 195 um
die, each with a 2 um core margin. The registers of these units take input ports straight, and
on such a sparse die hold repair needs more buffers than the stock 20 % of the instances, so
``syn/hold_buffers.tcl`` raises the limit for them (50 % or 100 %, given in ``syn/config.mk``).
``lmg_red_out`` took 1,608 hold buffers in clock tree synthesis in its passing layout. The units with RAM
macros (``lmg_replay``, ``lmg_rx_reorder``, ``lmg_red_stage_ram``) get a macro halo of 10 um
for the power grid rails and a hold buffer limit of 100 %, for the write data pins that take
input ports through little logic. ``lmg_phy_adapt`` is placed at 25 % utilization with a 50 %
limit, for the 5,892 hold buffers that its input-fed lane registers took in its last run.

A layout passes when every signal net is routed, the router leaves no DRC violation, and setup
and hold slack are at least 0 at WC and BC after clock tree synthesis and routing, at
480 MHz. The figures below come from ``syn/check_timing.py`` on the final report of each run.
Cells and area exclude the filler cells and include tap cells, clock buffers and the buffers
of timing repair. Slack is in picoseconds. Every signal net with two or more pins is routed
in each layout of the table.

======================================= ====== ========== ===== ======== ======= ======== ======= =========== === ========
Unit                                    Cells  Area (um2) Util. Setup WC Hold WC Setup BC Hold BC Routed nets DRC Commit
======================================= ====== ========== ===== ======== ======= ======== ======= =========== === ========
``lmg_lsm``                             1,747  200.4      39.5  577.1    50.8    780.7    28.1    1,659       0   fa1f470
``lmg_crc``                             34,450 4,685.2    36.2  344.9    62.3    879.1    36.6    33,521      0   f3866b0
``lmg_crc`` checker                     46,526 6,664.6    37.7  398.0    79.9    877.6    30.3    44,731      0   7184894
``lmg_tx_credit``                       1,456  165.9      38.9  560.3    53.6    788.8    50.7    1,314       0   4a36d11
``lmg_tx_result``                       13,884 1,848.5    39.7  441.2    37.0    954.5    56.7    14,015      0   19bc725
``lmg_red_lane``                        7,746  951.8      36.1  176.7    53.5    845.7    23.0    7,152       0   fa1f470
``lmg_red_ctx_checksum``                5,020  599.9      41.7  758.6    160.7   1,122.8  53.5    5,678       0   217bb8b
``lmg_red_out``                         24,259 3,163.8    11.5  340.0    63.0    686.0    29.4    22,157      0   462b701
``lmg_red_regs`` at 16 contexts         13,940 1,595.3    41.5  613.9    25.0    1,025.3  37.0    13,380      0   462b701
``lmg_regs``                            26,251 3,213.5    38.5  522.8    50.1    712.6    35.7    25,037      0   3e58ed8
``lmg_apb_bridge``                      959    109.5      44.0  1,210.5  67.0    1,342.0  30.5    911         0   7a359e8
``lmg_sec_regs``                        9,062  1,083.6    40.1  505.0    42.5    966.9    37.6    8,419       0   4bef01e
``lmg_sec_aes_round``                   10,541 1,065.5    34.9  35.7     161.8   457.4    121.3   10,184      0   4bef01e
======================================= ====== ========== ===== ======== ======= ======== ======= =========== === ========

Each row is the last layout of its unit, on the commit given, with the port clock reference of
the table in section Constraints. The RTL of every unit in the table is the same on that commit
as on the current one (the bridge differs in one comment), and so are its floorplan settings. The runs took 4.2 minutes
(``lmg_apb_bridge``) to 64.6 minutes (``lmg_crc``, 12.6 GB peak) on two or three threads. The
``lmg_regs`` run took 52.6 minutes at 8.2 GB, ``lmg_sec_regs`` 49.5 minutes at 3.5 GB and
``lmg_sec_aes_round`` 41.9 minutes at 2.1 GB, ``lmg_tx_result`` 47.9 minutes at 5.4 GB,
``lmg_red_regs`` at 16 contexts 37.3 minutes at 4.7 GB, ``lmg_red_out`` 85.8 minutes at 13.6 GB,
and the
``lmg_crc`` checker 180.6 minutes at 16.0 GB, of which detailed routing took most. Note that ``lmg_sec_aes_round`` is one round of
logic between input and output ports, so its setup figure carries both port delays (625 ps
each), and in the pipeline a round sits between two registers.

The other units of ``PNR_UNITS`` have no passing layout on their current RTL and settings:

=============================== ===================================================================
Unit                            State
=============================== ===================================================================
``lmg_phy_adapt``               Missed hold at BC by 55.4 ps (TNS -78,558.6 ps) in a layout of
                                commit ``4bef01e``, which routed all 71,243 nets with no DRC
                                violation and met setup (713.9 ps WC, 929.1 ps BC) and hold at WC
                                (38.5 ps). A run on commit ``ac5ba83`` on three threads met hold
                                at both corners after clock tree synthesis (5,892 hold buffers)
                                and after global routing, both with placement parasitics, so the
                                miss comes with the routed parasitics. Its detailed routing was
                                ended by signal 9 after 31 minutes at 24.3 GB, the memory of the
                                machine, so no routed database of it was seen here
``lmg_fec`` encoder             Passed on an earlier commit before the port clock reference. The
                                run on the current reference was ended by the memory guard of
                                the job queue after 36 minutes, beside the run above
``lmg_fec`` decoder             Not run on the current reference. The attempt on the old one
                                (238 ps) stopped in detailed routing at 15.1 GB with 11,937
                                violations open after the first iteration
``lmg_replay``                  Not run on the current reference. On the old one (276 ps) the
                                run was stopped in detailed routing at 18.9 GB
``lmg_tx_arbiter``,             Port clock reference measured, layout not run
``lmg_rx_reorder``,
``lmg_rx_unpack``,
``lmg_rx_deliver``,
``lmg_red_ctx_assemble``,
``lmg_red_ctx_table/small``,
``lmg_red_stage_ram/small``,
``lmg_sec_ghash_mul``
=============================== ===================================================================

The following logic is not in ``PNR_UNITS`` and has no layout:

=============================== ===================================================================
Logic                           Reason
=============================== ===================================================================
``lmg_tx_ingress``              173,899 cells after synthesis (four queues of 8 beats of 1,033
                                bits, 33,056 flip-flops, with their write and read selects). Its
                                queue ``lmg_tx_queue`` cannot be synthesized alone, because the
                                front end does not pass its type parameter from the command line
``lmg_tx_gearbox``              84,224 cells (the 24-granule store with its shift and append
                                selects). It has no parts, and its size has no parameter. Run
                                alone it misses setup at WC by 14.9 ps after synthesis, on the
                                input-to-output path from ``ack_point`` to ``absorb``, which
                                carries both port delays
``lmg_rx_buffer``               208,247 cells and 18 macros (the write-combine and read selects
                                and 8,452 flip-flops). At 256 granules it still has 204,426 cells,
                                because the granule count changes only pointers and RAM depth
``lmg_red_gate``                106,181 cells at 256 contexts and 47,380 at 16 contexts
                                (``make synth-lmg_red_gate FLOW_VARIANT=small``), past 40,000
                                at both sizes
Glue of the large units         The logic of ``lmg_tx_pack``, ``lmg_rx_order``, ``lmg_red_ctx``,
                                ``lmg_red_alu`` (the result select and tag pipe of each stage),
                                ``lmg_sec`` (key schedule ``lmg_sec_keys``, key streams, stream
                                store, tag check), ``lmg_port``, ``lmg_red_engine`` and
                                ``lmg_tile`` outside the parts above
=============================== ===================================================================

The flow on this machine needs memory roughly in proportion to the routed design. Detailed
routing of ``lmg_crc`` (34,450 cells) peaked at 12.6 GB, that of the ``lmg_crc`` checker at
16.0 GB, and that of ``lmg_phy_adapt`` (about 70,600 cells after clock tree synthesis)
went past 24 GB on three threads. The units above 80,000 cells are therefore out of reach
here whole.

Not run
~~~~~~~

The following runs were not made or did not finish:

- ``lmg_sec`` as one flat run (``make synth-lmg_sec``) ran 29 minutes and was ended by a
  signal from outside the flow at 7.1 GB, still in the optimization loop after memory mapping
  (more than 100 passes), where the S-box tables are turned into logic. It has not been run
  flat again. The unit is measured bottom-up instead (``make synth-models-lmg_sec``, see
  Results). Its flat join (``make synth-bottom-up-lmg_sec``) has not been run.
- ``lmg_red_alu`` was ended by a signal from outside the flow in technology mapping, at a
  12.4 GB peak. It has not been run again. ``lmg_red_lane`` and ``lmg_red_stage`` above were
  measured instead.
- ``lmg_red_ctx`` (with its table, gate, registers and staging RAMs as modules) spent more than
  35 minutes in ABC mapping of ``lmg_red_ctx_table`` with the speed script and had no result
  when work stopped. The second run was flat with the ABC area script (``make
  synth-lmg_red_ctx ABC_AREA=1 FLOW_VARIANT=area``), which replaces the five rounds of
  restructuring of the speed script with one choice pass and one mapping. Yosys handed ABC
  1,064,862 gates after 16 minutes, and the run was stopped by its 60-minute limit after 44
  minutes in ABC at 6.6 GB, with no mapped netlist. ``SYNTH_HIERARCHICAL`` together with the
  area script has not been tried. The context table, the 256-to-1 reads of the gate and the
  check of each arriving contribution against its context therefore have no figure.
- ``lmg_red_gate`` run alone (``make synth-lmg_red_gate``) finished synthesis with 106,181
  cells and 10,252 um2 (the Yosys cell report), but its timing did not finish, so it has no
  slack. Run alone, the gate takes the 256-context tables as 33,041 input port bits, and the
  timer in the flow keeps a separate path tag for the input delay of each port. It spent 11
  minutes seeding the arrivals of those ports, most of it comparing tags, and was stopped. In
  the tile the tables are registers, so the gate is timed inside ``lmg_red_ctx``, whose report
  lists it as a unit.
- ``make gatesim`` covers the units of ``GATESIM_UNITS`` only. The tile has not been simulated
  at gate level, and ``lmg_red_ctx`` only at 16 contexts.
