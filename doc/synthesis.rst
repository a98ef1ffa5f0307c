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
``make synth``                  Synthesis of the full default build (``lmg_tile``) and its
                                timing at both corners
``make synth-UNIT``             The same for one unit, for example ``make synth-lmg_fec``
``make synth-units``            Every unit of ``SYN_UNITS``, one after another
``make pnr``                    Every unit of ``PNR_UNITS`` from RTL to a routed layout,
                                then the sign-off check below
``make pnr-UNIT``               The same for one unit
=============================== ==========================================================

Two units have a build parameter that selects the receive half. You synthesize it with the
flow's own variables, for example::

   make synth-lmg_fec FLOW_VARIANT=decode VERILOG_TOP_PARAMS="Decode 1"
   make synth-lmg_crc FLOW_VARIANT=check VERILOG_TOP_PARAMS="Check 1"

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

After routing, ``make pnr-UNIT`` runs the same script on the final database with the
extracted parasitics and propagated clocks. It fails when any corner has negative setup or
hold slack or when the router left DRC violations. The flow itself stops on unrouted nets.

Corners
~~~~~~~

============ ============== ======== ============ ==========================================
Corner       Library        Voltage  Temperature  Checks
============ ============== ======== ============ ==========================================
WC (slow)    RVT, SS        0.63 V   100 C        Setup and hold, synthesis mapping
BC (fast)    RVT, FF        0.77 V   25 C         Setup and hold
============ ============== ======== ============ ==========================================

The fakeram macros have one timing model, which is used at both corners.

Constraints
-----------

==================== ================================================================
Item                 Value
==================== ================================================================
``clk``              2,083 ps (480 MHz)
``pclk``             5,000 ps (200 MHz), present in ``lmg_tile`` only
Input delay          30 % of the period (maximum), 5 % (minimum)
Output delay         30 % of the period (maximum), -20 ps (minimum, a 20 ps hold
                     time outside)
Input drive          ``BUFx2_ASAP7_75t_R``
Output load          4 fF
==================== ================================================================

APB ports (``apb_req``, ``apb_rsp`` and ``presetn``) are timed against ``pclk``, every other
port against ``clk``. The requirements give no APB clock, so 200 MHz is an assumption that
you can change at the top of the constraints.

The constraints have two exceptions, and both apply to the tile only:

- ``clk`` and ``pclk`` are asynchronous clock groups. The only crossing is the APB bridge,
  whose request and acknowledge pass through ``lmg_sync`` and whose data is held stable
  until it is acknowledged.
- ``rst_n`` and ``presetn`` are false paths. They assert reset directly, but release comes
  from the second flop of ``lmg_reset_sync``, which is timed on its own clock.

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
Reorder RAM           256 x 1863      fakeram7_256x256 8
Receive buffer (VC)   128 x 2080      fakeram7_256x256 9
Staging bank          128 x 1057      fakeram7_256x256 5
===================== =============== ================ ========

A port therefore holds 52 macros (replay, reorder and four receive buffers), and the tile
208 plus 40 for the staging banks of the reduction engine.

The macros are one-port with no write mask. ``lmg_ram_macro`` drives ``ce_in`` with the
request and ``we_in`` with the write enable. The wrapper keeps its read data from one read to
the next, and the mapping assumes that the macro output does the same while ``ce_in`` is low
and during a write. The fakeram timing model does not say otherwise, and a real memory that
does not hold its output needs an output register in ``lmg_ram_macro``.

The simulation models of the three shapes used are in ``syn/models/`` and behave as assumed
above. The testbench ``tb_ram_macro`` (``dv/unit/ram_macro``) checks the tiling against a
reference array at the depths and widths of the design and at row-tiled shapes, and checks
that read data holds between reads. The same models serve for simulation of a synthesized or
routed netlist.

Results
-------

The figures below were measured with ``make synth-UNIT`` (flow synthesis and
``syn/timing.tcl`` after synthesis) on a copy of the RTL taken before the latest changes to
``lmg_replay`` and ``lmg_rx_reorder``, so rerun them after such changes. Cells include the
macros, and area is the Liberty cell area including the macros. Slack is in picoseconds. No
unit measured here has negative setup slack after synthesis.

=================== ======= ====== ========== ============ ============ ==========
Unit                Cells   Macros Area (um2) Setup WC     Setup BC     Hold BC
=================== ======= ====== ========== ============ ============ ==========
``lmg_crc``         31,288  0      4,524      801.2        1,139.1      27.2
``lmg_fec``         10,559  0      1,774      992.6        1,234.7      27.2
``lmg_replay``      14,128  8      24,230     136.4        670.2        27.2
=================== ======= ====== ========== ============ ============ ==========

``lmg_crc`` and ``lmg_fec`` were synthesized with their default parameters, which select
the transmit half (generator and encoder). The worst paths are these:

=================== ===============================================================
Unit                Worst setup path at WC
=================== ===============================================================
``lmg_crc``         Input ``in_half`` through the first stage of the CRC XOR tree to
                    ``s1_partial`` (15 cells)
``lmg_fec``         Input ``in_half`` through the parity XOR tree to
                    ``g_encode.s1_remainder`` (10 cells)
``lmg_replay``      Input ``rx_ctl`` through ACK and NAK decoding, the NAK queue
                    pick and the replay select to ``ce_in`` of the eight replay RAM
                    macros (25 cells, ending on a net with fanout 8 and a 290 ps slew)
=================== ===============================================================

The ``lmg_replay`` path starts at a port, so it carries the 30 % input delay (625 ps). In
the tile the same path starts at the CRC checker's output register, which gives it more
margin than is shown here.

Not run
~~~~~~~

The following runs were not made or did not finish:

- ``make synth`` (the full ``lmg_tile``) was not run. The machine had 24 GB shared with other
  jobs, and the full default build is far larger than any unit measured here.
- ``lmg_red_alu`` synthesis was stopped by the operating system when memory ran out
  (signal 9 in the technology mapping step, after 4.7 GB) and has no result.
- ``lmg_tx_pack`` and the receive half of ``lmg_fec`` were started but stopped before
  synthesis finished. The receive half of ``lmg_crc`` was not started.
- ``lmg_rx_order``, ``lmg_red_ctx`` and ``lmg_sec`` were not started.
- ``make pnr`` has not completed for any unit. One layout of ``lmg_crc`` ran through
  clock tree synthesis and was stopped in global routing, so there is no routed result, DRC
  count or post-route slack. After clock tree synthesis it had 37,489 instances (3,202 of
  them hold buffers), and its worst slack over both corners, with placement parasitics, was
  567.9 ps for setup and 0.0 ps for hold. That run used an output hold time of 50 ps, which
  the constraints have since lowered to 20 ps.
- Simulation of a synthesized netlist in Icarus has not been set up.
