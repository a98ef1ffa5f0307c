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
cryptography) are installed into `build/venv` by `make venv`, at the versions that the Makefile
pins.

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
proof runs as twelve tasks in parallel. In the last CI run all five passed in 265 s. `make mutants`
plants each of the deliberate test bugs of `dv/mutants/mutants.tsv` in its own copy of the RTL
and checks that its unit test catches it. `make model` runs the protocol models with rumur,
`make synth` synthesizes the tile on ASAP7 bottom-up (each large unit on its own, then the logic
above them with the units as black boxes) and times it at both corners with a timing model of
every unit, `make pnr` lays out every unit of `PNR_UNITS` alone, units past 40,000 cells part by part and the
context unit at 16 contexts, and fails if any of them fails (see `doc/synthesis.rst`, section Layout results),
`make gatesim` simulates the synthesized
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

The last `.ci/run`, on an eight-core machine, took 29.5 minutes (1,752 seconds in `make ci`)
and 195 minutes of processor time, measured by `make ci`, which prints both for every stage. It
ran beside a whole-tile synthesis, so its stage times are somewhat longer than on an idle
machine. Stages overlap, so their times add up to more than the whole run. Every test and check
passed (194 tests, no known failure, 52 mutant rows with no survivor), and the memory of all CI
processes peaked at 15.2 GB.

| Stage | Runs beside | Time (s) | Processor time (s) |
| --- | --- | --- | --- |
| Security build testbench (`build-sec`) | every stage but coverage | 748 | 1,814 |
| Lint of three builds (`lint`) | builds | 247 | 226 |
| Proofs (`formal`) | builds | 244 | 271 |
| Elaboration of the default and link builds (`elab`) | builds | 316 | 370 |
| Unit testbenches (`build-units`) | security build, lint, formal, elab | 249 | 831 |
| Default and link testbenches (`build-top`) | security build and its elaboration | 676 | 1,833 |
| Unit, link and default tests (`test-main`) | mutants, security build tests | 820 | 1,931 |
| Mutants (`mutants`) | every test | 618 | 1,769 |
| Security build tests (`test-sec`) | `test-main`, mutants | 885 | 2,262 |
| Security build elaboration (`elab-sec`) | every build | 373 | 357 |
| Coverage (`coverage`) | nothing | 7 | 6 |

The run has not been timed on a two-core machine. Its processor time divided by two is about
97 minutes, within the 120-minute limit.

## Measured results

Targets are those of the requirements. Link figures come from the top-level tests (two tiles
back to back, channel delay 16 cycles each way, seed 1), run by `make test` unless the row says
otherwise. The first figure column is the default build (the link build gives the same link
figures), the second the security build. The runs behind the synthesis, layout and gate-level
rows, with their paths, cell counts and commits, are described in `doc/synthesis.rst`. See
`doc/known_issues.rst` for what is not met and for the runs outside `make test`.

| Figure | Target | Measured | Measured, security build | Make target (test) |
| --- | --- | --- | --- | --- |
| Transmit latency, first `s_axis` beat to first lane word | at most 14 cycles | 10 to 11 cycles | 12 to 13 cycles | `make test` (`latency`) |
| Receive latency, first lane word to first `m_axis` beat | at most 22 cycles | 15 to 19 cycles | 16 to 20 cycles | `make test` (`latency`) |
| NAK received to first lane word of the replay | at most 24 cycles | 19 cycles | 19 cycles | `make test` (`nak_latency`) |
| Goodput at a post-FEC flit error rate of 1e-2, one VC | at least 95% of error-free | 99.2% | 99.1% (20,000-cycle windows, outside `make test`) | `make test` (`goodput`) |
| Goodput at a post-FEC flit error rate of 1e-2, mixed VCs | at least 95% of error-free | 96.8% | 96.7% (20,000-cycle windows, outside `make test`) | `make test` (`goodput`) |
| Go-back-N passes at 1e-3 over 200,000 flits | none | none (200,524 flits) | none (200,232 flits, outside `make test`) | `make test` (`gbn_1e3`) |
| Reduction, four ports of BF16 at one contribution per flit | no backpressure on VC 2 | 0.500 chunks per cycle, no stall on VC 2 | 0.500 chunks per cycle, no stall on VC 2 | `make test` (`red_throughput`) |
| Reduction results across two error seeds | bit-identical | identical (1,024 results) | identical | `make test` (`red_error_seeds`) |
| Setup slack after synthesis at 480 MHz, ASAP7 slow corner, whole tile | at least 0 ps | +65.2 ps (BC +743.8 ps), crossing paths of the APB bridge included | not measured | `make synth` |
| The same, unit-alone figure, worst unit | at least 0 ps | 56.0 ps (`lmg_rx_order`), met | -49.0 ps (`lmg_rx_order` with `Sec` at 1), missed | `make synth-UNIT` |
| The same, unit-alone figure, parts of units too large to run whole | at least 0 ps | -19.9 ps (`lmg_red_stage`), missed | 330.8 ps (`lmg_sec_aes_pipe`) | `make synth-UNIT` |
| The same, unit-alone figure, `lmg_red_ctx`, `lmg_red_gate`, `lmg_red_alu` and `lmg_sec` | at least 0 ps | -94.4 ps (`lmg_red_alu`, before the carry select), missed; `lmg_red_ctx` at 256 contexts and `lmg_red_gate` not timed | +307.5 ps (`lmg_sec`), met | `make synth-bottom-up-lmg_red_alu`, `make synth-models-lmg_sec` |
| Unit-alone layout at 480 MHz: every net routed, no router DRC violation, setup and hold at least 0 ps at WC and BC | pass per unit | pass for 14 of the 25 units of `make pnr` (`lmg_lsm`, `lmg_crc` and its checker, the `lmg_fec` encoder, `lmg_tx_credit`, `lmg_tx_result`, `lmg_red_lane`, `lmg_red_ctx_checksum`, `lmg_red_regs` at 16 contexts, `lmg_red_out`, `lmg_regs`, `lmg_apb_bridge`, `lmg_sec_regs`, `lmg_sec_aes_round`); `lmg_phy_adapt` missed hold at BC by 55.4 ps; the other units not laid out on the current port reference; `lmg_tx_ingress`, `lmg_tx_gearbox`, `lmg_rx_buffer` and `lmg_red_gate` not laid out | not run (`lmg_sec_*` parts are of the security build) | `make pnr`, `make pnr-UNIT` |
| Unit-alone synthesized netlist in Icarus, from X: every control output known after reset, and one test | pass | pass for all 13 netlists of `make gatesim`, with the RAM models that drive X | not run | `make gatesim` |
| Top-level tests `smoke` and `burst12` with the netlists of seven units in port 0 of tile A, in Verilator | pass | pass, measured before the restart count and the RAM models that drive X | not run | `make gatesim-top` |
