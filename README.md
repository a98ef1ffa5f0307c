# Lamongan-LL

Lamongan-LL is a four-port flit link layer and in-network reduction tile for the switch ASIC of
a training rack. Each port joins four 256-bit SerDes lanes to AXI4-Stream toward the crossbar,
with the virtual channel in TUSER. Messages cross the link in 256-byte flits with CRC-64 and
four-way interleaved RS(64,62) FEC, and lost flits are replayed selectively from a 256-flit
window. A tile-level engine reduces FP32, BF16 and INT32 contributions in a fixed rank order
with residue-checked arithmetic and multicasts the results to every port. AES-256-GCM per port
is a build option. Registers are on APB4.

```
            +------------------------------- lmg_tile --------------------------------+
 s_axis --> | lmg_tx_pack -> [lmg_sec] -> lmg_replay -> lmg_crc -> lmg_fec -> lmg_phy_adapt | --> lanes
 m_axis <-- | lmg_rx_order <- [lmg_sec] <- lmg_crc <- lmg_fec <- lmg_phy_adapt          | <-- lanes
            |      | engine-mode VC 2                        ^ results, every port        |
            |      +--> lmg_red_ctx -> lmg_red_alu -> lmg_red_out                          |
 APB4 ----> | lmg_apb_bridge -> lmg_regs          lmg_lsm per port                        |
            +------------------------------------------------------------------------------+
                              (x4 ports; reduction engine shared by the tile)
```

## Features

- Four ports, each 4 x 256-bit lanes with lane deskew of up to 8 cycles and lane reversal.
- 256-byte flits: 6-byte header, 14 slots of 16 bytes, CRC-64/XZ, four byte-interleaved
  RS(64,62) codewords correcting one symbol each.
- Four virtual channels with absolute credit limits and 32 KiB of receive buffer per VC.
- Selective replay with cumulative ACK, NAK queue of 8, replay timer and go-back-N fallback.
- Link state machine with training, resync, retrain and re-initialization.
- Reduction engine with 256 contexts, rank-ordered FP32, BF16 and INT32 sum, min and max.
- Optional AES-256-GCM per port.
- APB4 registers with a C header in `include/lmg_regs.h`.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | SystemVerilog RTL and the file list of each shipped build (`lmg_default.f`, `lmg_link.f`, `lmg_sec.f`) |
| `dv/` | Unit testbenches (`dv/unit`), the top-level testbench (`dv/top`), protocol models (`dv/model`), test inputs (`dv/tests`) |
| `doc/` | Interface specification, design review, test plan, known issues, design notes |
| `syn/` | Elaboration and synthesis scripts |
| `include/` | Register header for software |

## Build and test

You need Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys with yices and bitwuzla, eqy,
ccache, z3 (the solver behind `randomize()` in Verilator), and Python 3 with `venv`. The
Python packages used for reference vectors (galois, reedsolo, NumPy, ml-dtypes, softfloatpy,
cryptography) are installed into `build/venv` by `make venv`.

The test command is:

```
make ci
```

It runs the targets below in stages (`dv/run_ci.sh`) and ends with the time of each stage and
one `N passed, N failed` line over every test.

`make lint` runs Verilator `-Wall` and slang on every shipped build, `make elab` reads each
build with Yosys and fails on any latch, combinational loop, undriven or multiply driven net,
and `make test` runs every unit and top-level test on fixed seeds and prints `N passed, N
failed`. Every test binary is built with Verilator line and user coverage, and each test
writes its own coverage data, so `make coverage` only merges the data of the whole list and
checks line and branch coverage of each build and the cover points of the test plan.
`make formal` runs the SymbiYosys proofs of `dv/formal`, and all five decide. The NAK queue
proof runs as twelve tasks in parallel. In the last CI run all five passed in 622 s on a loaded machine. `make mutants`
plants each of the deliberate test bugs of `dv/mutants/mutants.tsv` in its own copy of the RTL
and checks that its unit test catches it. `make model` runs the protocol models with rumur,
`make synth` synthesizes the tile on ASAP7 bottom-up (each large unit on its own, then the logic
above them with the units as black boxes) and times it at both corners with a timing model of
every unit, `make pnr` lays out single units, `make gatesim` simulates the synthesized
netlists of those units in Icarus, and `make gatesim-top` runs two top-level tests with the
netlists of small units in one port, all five outside CI. `.ci/run` installs what the checks need
and runs the test command.

The security build's testbench is the longest build, so CI starts it first and runs lint,
the proofs, elaboration, the unit builds, the other two top-level builds, their tests and the
mutants beside it. Its tests start when it ends. Its elaboration starts when the other two
elaborations have ended and its testbench has left the Verilator front end, because the large
processes together come close to 24 GB. Coverage runs last, on the data of every test. CI
samples the memory of all its processes every 5 s and prints the peak.

Four choices are meant to cut the compile time (the known issues give what they achieved). Each
top-level test runs in an initial process of its own, because Verilator inlines every task that a
process calls into that process's C++ coroutine, and one process calling every test compiled as a
single function for over 20 minutes. The top-level testbenches keep `lmg_port` and `lmg_red_engine` as classes of their own
(`dv/lmg_tb.vlt`), so that the C++ of the eight ports and the two engines is compiled once, not
once per instance. They compile the reduction lane and the AES pipeline once as Verilator
hierarchical blocks. Unit testbenches and mutant copies compile at `-O0`, because they run for
seconds and their compile dominates. `dv/verilate.sh` verilates before it compiles, because a
parallel Verilator 5.052 `--build` of a hierarchical testbench runs a block's Verilator twice
at once into one folder. ccache (in `build/ccache`) shares compiled objects between builds and
mutant copies. Yosys checks the reduction lane and the AES pipeline once on their own,
including that no input reaches an output without passing a register, and reads them as black boxes in the whole build, which hides no loop.

The last `.ci/run`, on an eight-core machine, took 47.2 minutes (2,820 seconds in `make ci`)
and 200 minutes of processor time, measured by `make ci`, which prints both for every stage. It
ran beside a whole-tile synthesis, unit layouts and gate-level runs, so its stage times are
longer than on an idle machine. Stages overlap, so their times add up to more than the whole
run. Every test and check passed (184 tests, one known failure, 52 mutant rows with no
survivor), and the memory of all CI processes peaked at 13.8 GB.

| Stage | Runs beside | Time (s) | Processor time (s) |
| --- | --- | --- | --- |
| Security build testbench (`build-sec`) | every stage but coverage | 1,557 | 1,914 |
| Lint of three builds (`lint`) | builds | 619 | 238 |
| Proofs (`formal`) | builds | 622 | 299 |
| Elaboration of the default and link builds (`elab`) | builds | 723 | 363 |
| Unit testbenches (`build-units`) | security build, lint, formal, elab | 588 | 845 |
| Default and link testbenches (`build-top`) | security build and its elaboration | 1,184 | 2,003 |
| Unit, link and default tests (`test-main`) | mutants, security build tests | 1,041 | 2,170 |
| Mutants (`mutants`) | every test | 727 | 1,976 |
| Security build tests (`test-sec`) | `test-main`, mutants | 1,143 | 2,744 |
| Security build elaboration (`elab-sec`) | every build | 759 | 368 |
| Coverage (`coverage`) | nothing | 7 | 6 |

The run has not been timed on a two-core machine. Its processor time divided by two is about
100 minutes, within the 120-minute limit, with little to spare.

## Measured results

Targets are those of the requirements. Figures come from the top-level tests of `make test`
(two tiles back to back, channel delay 16 cycles each way, seed 1). The first figure column
is the default build (the link build gives the same link figures), the second the security
build. See `doc/known_issues.rst` for what is not met.

| Figure | Target | Measured | Measured, security build | Make target (test) |
| --- | --- | --- | --- | --- |
| Transmit latency, first `s_axis` beat to first lane word | at most 14 cycles | 10 to 11 cycles | 12 to 13 cycles | `make test` (`latency`) |
| Receive latency, first lane word to first `m_axis` beat | at most 22 cycles | 15 to 19 cycles | 16 to 20 cycles | `make test` (`latency`) |
| NAK received to first lane word of the replay | at most 24 cycles | 19 cycles | 19 cycles | `make test` (`nak_latency`) |
| Goodput at a post-FEC flit error rate of 1e-2, one VC | at least 95% of error-free | 99.2% (7.00 granules per cycle error-free) | 99.1% (6.50 granules per cycle error-free, `make top-run-goodput TOP_CFG=sec TOP_ARGS_sec_goodput=+window=20000`); `make test` uses windows too short for the figure | `make test` (`goodput`, 5,000-cycle windows in the security build) |
| Goodput at a post-FEC flit error rate of 1e-2, mixed VCs | at least 95% of error-free | 96.8% (6.58 granules per cycle error-free) | 96.7% (6.40 granules per cycle error-free, `make top-run-goodput TOP_CFG=sec TOP_ARGS_sec_goodput=+window=20000`); `make test` uses windows too short for the figure | `make test` (`goodput`, 5,000-cycle windows in the security build) |
| Go-back-N passes at 1e-3 over 200,000 flits | none | none (200,524 flits, 181 destroyed) | none (200,232 flits, 181 destroyed, 180 replays, 21 minutes, `make top-run-gbn_1e3 TOP_CFG=sec TOP_ARGS_sec_gbn_1e3=+flits=200000 TOP_TIMEOUT=7200`); `make test` runs 20,000 flits (20,197 flits, 20 destroyed, none) | `make test` (`gbn_1e3`) |
| Reduction, four ports of BF16 at one contribution per flit | no backpressure on VC 2 | 0.500 chunks per cycle, no stall on VC 2 | 0.500 chunks per cycle, no stall on VC 2 | `make test` (`red_throughput`) |
| Reduction results across two error seeds | bit-identical | identical (1,024 results) | identical | `make test` (`red_error_seeds`) |
| Setup slack after synthesis at 480 MHz, ASAP7 slow corner, whole tile | at least 0 ps | +65.3 ps (TNS 0), hold +48.6 ps; BC setup +719.9 ps, BC hold -1.5 ps before clock tree synthesis (for information); second pass with leaf models; worst path from `ctx_ranks` of `lmg_red_regs` into `written_valid` of `lmg_red_ctx_table`; 424 macros; measured on commit `aedc5ba`, before the restart acknowledge of training and the residue count of `lmg_red_out`; see `doc/synthesis.rst` | not measured | `make synth` |
| The same, per unit run alone (worst of `lmg_tx_pack`, `lmg_replay`, `lmg_fec` decoder, `lmg_crc` checker, `lmg_phy_adapt`, `lmg_red_out`, `lmg_rx_order`, `lmg_rx_unpack`, `lmg_regs`, `lmg_apb_bridge`) | at least 0 ps | 56.0 ps (`lmg_rx_order` with `Sec` at 0, TNS 0, from the input `rx_flit` into the NAK frontier), met; `lmg_tx_pack` 102.2 ps; the others 229.3 ps or more (`lmg_replay` 319.9 ps), see `doc/synthesis.rst` | -49.0 ps (`lmg_rx_order` with `Sec` at 1, TNS -77.0 ps, from the input `plain_body` into `out_done` of the unpacker), missed; `make synth-lmg_rx_order FLOW_VARIANT=sec VERILOG_TOP_PARAMS="Sec 1"` | `make synth-UNIT` |
| The same, parts of units too large to run whole (`lmg_red_lane`, `lmg_red_stage`, `lmg_sec_aes_pipe`, `lmg_sec_ghash`) | at least 0 ps | -19.9 ps (`lmg_red_stage`, TNS -73.6 ps, from an input with the 30% input delay), missed; `lmg_red_lane` 274.6 ps | 330.8 ps (`lmg_sec_aes_pipe`), 878.6 ps (`lmg_sec_ghash`) | `make synth-UNIT` |
| The same, `lmg_red_ctx`, `lmg_red_gate`, `lmg_red_alu` and `lmg_sec` | at least 0 ps | `lmg_red_alu` bottom-up -94.4 ps (TNS -16,204.8 ps, `make synth-bottom-up-lmg_red_alu`, before the carry select), missed; `lmg_red_ctx` at 256 contexts not finished (stopped after 44 minutes in ABC on its second run), at 16 contexts 173.3 ps (TNS 0, hold 76.1 ps, BC setup 841.3 ps, `make synth-lmg_red_ctx FLOW_VARIANT=small VERILOG_TOP_PARAMS="Cfg lmg_pkg::LmgCfgSmall"`), `lmg_red_gate` alone synthesized but its timing did not finish, see `doc/synthesis.rst` | `lmg_sec` bottom-up +307.5 ps (TNS 0), met, on a path from the input `stage_valid` to the output `stage_ready`; hold +71.7 ps; BC setup +583.3 ps; 3,132,997 cells, 14 macros (`fakeram7_64x256`), see `doc/synthesis.rst` | `make synth-UNIT`; `lmg_sec`: `make synth-models-lmg_sec` |
| Layout at 480 MHz, ASAP7, after clock tree synthesis and routing: every net routed, no router DRC violation, setup and hold at least 0 ps at WC and BC | pass per unit | met by `lmg_lsm` (setup 609.9 ps WC, 782.0 ps BC; hold 3.0 ps WC, 30.1 ps BC), `lmg_red_lane` (213.2, 905.6; 19.9, 30.2), the `lmg_fec` encoder (920.2, 1,184.7; 26.0, 42.3), `lmg_red_out` (253.5, 667.2; 5.1, 26.2, on a 170 um die for its 5,452 pins, with 5,636 hold buffers) and `lmg_apb_bridge` (1,144.4, 1,313.8; 50.2, 29.3), each with every net routed and 0 router DRC; missed: `lmg_phy_adapt` met hold with 32,777 buffers and then failed detailed placement (DPL-0036), `lmg_replay` stopped in clock tree synthesis at the hold buffer limit (worst hold -419.6 ps on its RAM write data pins), the `lmg_fec` decoder the same (-33.2 ps left), `lmg_crc` and its checker were ended by signal 9 in detailed routing (4.5 and 13.6 GB); `lmg_regs` was stopped in detailed routing to free memory and `lmg_rx_unpack` has not been laid out; units too large to lay out here: `lmg_tx_pack`, `lmg_rx_order`, `lmg_sec`, `lmg_red_ctx` at 256 contexts and at 16 contexts (245,256 cells after `make synth-lmg_red_ctx FLOW_VARIANT=small VERILOG_TOP_PARAMS="Cfg lmg_pkg::LmgCfgSmall"`); see `doc/synthesis.rst` (Layout results) | not run | `make pnr-UNIT` |
| Synthesized netlist in Icarus, from X: every control output known after reset, and one test | pass | every unit of `make gatesim` passes on commit `f4abf62`: `lmg_lsm`, `lmg_phy_adapt`, `lmg_crc` and its checker, `lmg_fec` encoder and decoder, `lmg_replay`, `lmg_red_out`, `lmg_red_lane`, `lmg_rx_unpack`, `lmg_regs`, `lmg_apb_bridge` and `lmg_red_ctx` at 16 contexts; `lmg_red_out` again after its residue count changed (`make gatesim-lmg_red_out`); see `doc/synthesis.rst`; no top-level test, the tile is too large for Icarus | not run | `make gatesim` |
| Top-level tests `smoke` and `burst12` with the netlists of `lmg_lsm`, `lmg_phy_adapt`, `lmg_crc` (both), `lmg_fec` (both) and `lmg_replay` in port 0 of tile A, in Verilator with the cells expanded from their Liberty functions | pass | pass on commit `f4abf62` of main, which has the restart acknowledge of training, 12 minutes in all; on `aedc5ba` both logs were the same as on the RTL, build 28.5 min at a 10.7 GB peak on a loaded machine (see the synthesis document, section Gate-level simulation) | not run | `make gatesim-top` |
