# Sciacca-LBIST

Sciacca-LBIST is the test-access, scan-compression and logic BIST subsystem of
an automotive radar back end, written in SystemVerilog. An IEEE 1149.1 TAP and
four low-pin-count channels feed a frame receiver, which drives a 64-bit ring
generator and phase shifter in front of 128 scan chains. The unload side masks
X by chain group, compacts 128 chains into 8 outputs and compares a 64-bit
MISR signature on chip. A codeword decoder with a reloadable dictionary can
sit in front of the ring or feed the chains directly. An on-chip clock
controller produces the shift and capture pulses and keeps scan enable low
unless the functional side has acknowledged the quiesce request. An
in-system LBIST manager with an APB4 register file runs up to four sessions
from the same ring, seeded as a PRPG, compares the final signature and
re-runs a failing session against a checkpoint table to find the first
failing window. A fault detection unit checks the subsystem's own control
flops against their reachable values and raises the fault line.

```
 TCK TMS TDI TRST                     i_chan[3:0]              o_quiesce_req / i_quiesce_ack
        │                                  │                               │
     sc_tap ──CWDATA nibbles (sc_afifo)──► sc_lpct ◄── CONFIG           sc_occ ──► o_cut_clk, o_scan_en,
        │  register access, status (sc_xhs)  │   ▲                         ▲          o_cut_rst_n
        │                                    │   └── sc_cwdec ◄─ payload   │ shift, capture,
        │                      slices ◄──────┤       (CONTROL, CODEWORD)   │ reset sequence
        │   LBIST registers                  ▼                             │
        ├──────────────► sc_lbist ──seed──► sc_ring (ring generator, phase shifter) ── load mux ──► o_chain_si[127:0]
 APB4 ──────────────────►  │  ▲ sc_ram_1p (checkpoint table)                                          │
 i_lbist_start, i_wake_req ┘  │ signature, checkpoints                                        CUT scan chains
        │                     │                                                                     │ i_chain_so[127:0]
 o_tdo ◄┴─── STATUS ◄──── sc_misr ◄── sc_cmp (128→8) ◄── sc_xmask (16 groups, length cut-off) ◄──────┘
                                        └──► o_resp[1:0] (diagnostic mode)

 sc_fdm: 21 control-flop partitions, parity of sc_lpct, sc_cwdec, sc_xmask, sc_lbist, sc_occ reset timers, capture pulse count ──► o_fault, STATUS, RESULT
```

## Features

| Feature | State |
| --- | --- |
| IEEE 1149.1 TAP: 16-state controller, 8-bit IR, BYPASS, IDCODE, SAMPLE/PRELOAD and EXTEST control of an external boundary-scan register | built |
| Private TAP registers CWDATA, CONFIG, LBIST and STATUS, crossing to the core through a Gray-pointer FIFO and toggle handshakes | built |
| Resets of one clock domain alone, with synchronized reset indications and realignment of the crossings | built |
| Frame receiver for LINEAR, CODEWORD, CONTROL and RESUME frames from the channels or from TDI (TAP-only patterns), CRC-16 per load, resume wait after every error | built |
| 64-bit ring generator (8 feedback taps, 16 injected bits) and 144-output phase shifter from a generated constant table | built |
| X masking of 16 groups (hold, new mask from the ring, full mask, CONTROL MASK), forced full mask and MISR hold on unloads without a response, per-chain length cut-off | built |
| XOR compactor 128 to 8 with distinct odd-weight columns, diagnostic routing to the response pins | built |
| 64-bit MISR, on-chip compare, first failing index, mismatch count | built |
| Clock controller: quiesce handshake, settle windows, single and launch-on-capture double pulses, CUT reset after a core reset and after an LBIST run | built |
| Codeword decoder (reloadable dictionary with parity, literal, run-length and control codewords, one codeword per cycle) | built |
| CODEWORD frames into the chains or into the ring injectors, runs held across a load end, the stream rate rule | built |
| In-system LBIST manager: APB4 and TAP register file, four session descriptors, quiesce timeout, wake, watchdog and stop aborts, controlled CUT reset sequence, MISR checkpoints every 256 patterns in a 256 x 64 RAM, diagnosis re-run to the first failing window, interrupt and fault line | built |
| Fault detection over 21 partitions of 184 control flops, with reachable values proved by SymbiYosys, parity checks of the configuration, dictionary, mask and LBIST registers, a comparison of the two CUT reset timers, and a count of the CUT clock pulses of every capture window | built |

## Documents

- doc/interface.rst: ports, registers, stream and codeword formats, errors and resets
- doc/verification.rst: testbenches, tests, reference model and what each target runs
- doc/design_review.rst: review findings with their fixes and covering tests
- doc/protocol.rst: the protocol models of the retry exchange and what they found
- doc/known_issues.rst: failing tests, missed targets and features not built
- doc/coverage.rst: the LBIST circuit under test, its scan stitching and the kyupy coverage flow
- dv/coverage/results.rst and dv/campaign/results.rst: generated results of the coverage flow and the fault-injection campaign
- include/sc_regs.h: register map for tester and host software

## Running

The test command, which CI runs on a clean clone through `.ci/run`, is:

```
make -j8 lint elab test coverage formal mutants
```

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the shipped file lists, with the waivers in rtl/lint |
| `make elab` | Yosys reads the whole design and fails on any unintended latch, combinational loop, undriven or multiply driven net |
| `make test` | unit tests, the reference model self-tests (scan path and LBIST), the polynomial check, the encoder and compressor samples, the table and register header checks, the top-level, TAP-level and LBIST tests, the gate-level tests of the `make synth` netlist, the OpenOCD scan, the fault-table hash, the functional test of the LBIST circuit under test, a short sample of its kyupy coverage flow, an LBIST session through `sc_top` on its netlist and a 200-flip sample of the fault-injection campaign |
| `make coverage` | the unit, top-level, TAP-level and LBIST testbenches rebuilt with Verilator line and branch coverage and merged, with the exclusions of dv/coverage_waivers.txt and the cover points of the corner cases. It fails below 90% or on an unhit cover point |
| `make formal` | SymbiYosys proofs of the FIFO, the handshakes, the clock controller and the nibble source, and the same properties as SVA in Verilator |
| `make mutants` | the committed mutant table, each mutant on a copy of rtl/ against its catching test, and the eqy proofs of the waived rows |
| `make encoder-full` | the encoder target on 500 patterns per density |
| `make synth` | Yosys synthesis for IHP SG13G2 with the checkpoint RAM macro, and OpenSTA timing at the slow corner |
| `make gls-synth` | gate-level simulation of the `make synth` netlist in Icarus Verilog: TAP, LINEAR and CODEWORD patterns, a CRC error with RESUME and an LBIST session, against the reference model |
| `make gls` | the same tests on the synthesized and routed netlists of `make pnr` |
| `make pnr` | the OpenROAD flow for IHP SG13G2 on the whole `sc_top` at full size with the RAM macro, from syn/pnr/config.mk and syn/sc_top.sdc, then `make pnr-check` |
| `make pnr-check` | reads the reports of `make pnr` and fails on negative setup or hold slack at either corner, a DRC marker, an unrouted net or an unplaced macro |
| `make fdm-table-check` | reruns the SymbiYosys reachability flow and compares it with the committed table |
| `make model` | the Murphi models of the frame, CRC and RESUME exchange, with Rumur |
| `make lbist-coverage` | kyupy stuck-at fault simulation of the range-FFT butterfly and decimation filter under 16,384 LBIST loads, writing dv/coverage/results.rst |
| `make fault-campaign` | 10,000 single flips in the control flops during LBIST sessions, writing dv/campaign/results.rst |
| `make lbist-signature` | the expected MISR signature of an LBIST session on that circuit (`LBIST_SEED`, `LBIST_PATTERNS`, `LBIST_GROUP_MASK`) |

Verilator 5.052, slang, Yosys 0.69 with SymbiYosys and eqy, OpenSTA, Icarus
Verilog 13, OpenOCD, GCC, Python 3 with `galois`, `kyupy` 0.0.5 and `numba`,
and the IHP SG13G2 PDK under `$PDK_ROOT` (for `make synth`, the cell models of
the coverage flow and the gate-level simulation) are expected. `make model`
also needs Rumur, and `make pnr` the OpenROAD flow under `$FLOW_HOME`.

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Patterns encoded at 2% care bits, L = 1,200, W = 8 | at least 95% | 500 of 500 (100.0%) | `make encoder-full` |
| Patterns encoded at 3% care bits | at least 80% | 445 of 500 (89.0%) | `make encoder-full` |
| Linear pattern period with continuous channels, L = 1,200, C = 5, W = 8 | at most L + C + 8 = 1,213 shift cycles | 1,213 shift cycles | `make top-long-period` |
| Backpressure cycles of the decoder and the receiver on worst-case continuous CODEWORD streams | 0 | 0 (decoder), 0 (receiver) | `make unit-cwframe` |
| Compression of ATPG-like sets at 2% care bits, zero and repeat fill (decoded bits over stream bits, headers and IDLE included) | | 4.66 and 1.36 | `make compress-sample` |
| LBIST stuck-at coverage of the range-FFT butterfly and CIC decimator (1,244 scan cells, 91,036 uncollapsed faults) in 16,384 patterns, seed `64'h5eed_0000_0000_0001` | at least 90% | 98.78% (1,107 undetected, listed in dv/coverage/results.rst) | `make lbist-coverage` |
| Single flips in the control flops during LBIST sessions that changed the outcome and ended in a reported pass (10,000 flips, seed `flips`) | at most 1% | 4 of 6,104 (0.07%), none on a defective CUT, listed in *Fault-injection campaign results* | `make fault-campaign` |
| Line and branch coverage of rtl/sc_top.f over every testbench, exclusions in dv/coverage_waivers.txt | at least 90% each, every cover point hit | 98.5% lines, 98.0% branches, 13 of 13 cover points on the version before; not re-measured on this one, where `make coverage` in CI enforces the target | `make coverage` |
| SymbiYosys proofs of the FIFO, handshakes, clock controller and nibble source (abc pdr, unbounded) | all pass | 12 of 12 proofs and 5 of 5 cover tasks on the version before; the FIFO, handshake and clock controller proofs were rerun and pass on this one | `make formal` |
| `.ci/run` on a clean clone, `make -j8 lint elab test coverage formal mutants` on an eight-core machine | half an hour for the six targets | not measured to the end on this version, whose mutant table has 55 rows and whose `make test` adds `make synth` and the gate-level tests (13 min 31 s on the version before) | `.ci/run` |
| Mutants of the committed table, two draws, killed by their catching tests | all, at most two waived | 52 of 55 killed, M10 and M46 waived as equivalent by eqy, M35 survives (known issue) | `make mutants` |
| Core clock at the slow SG13G2 corner (1.08 V, 125 C), before placement | 80 MHz (12.5 ns) | worst setup slack +1.96 ns (LBIST session register to `o_prdata`); hold -0.56 ns at the RAM macro inputs, which have no hold buffers before placement (known issue), +0.27 ns elsewhere | `make synth` |
| TCK at the slow corner, before placement | 20 MHz (50 ns) | worst setup slack +2.99 ns, hold +0.27 ns | `make synth` |
| Crossings between the core and TAP clocks, bounded by 12.5 ns | no negative slack | +6.50 ns | `make synth` |
| Cells after synthesis (flops), with the 256 x 64 RAM macro | | 38,620 (6,480), 743,870 um2 | `make synth` |
| Core clock at the slow corner after global routing, second layout run (detailed route not finished) | 80 MHz, no negative setup or hold slack | worst setup slack -0.135 ns (79.1 MHz), `tap_pending_r` to `o_prdata` (known issue); worst hold slack +0.200 ns; 61,972 instances, 59% utilization | `make pnr` |
| Gate-level tests of the `make synth` netlist from X in Icarus Verilog | all pass, every control output known after reset | 5 of 5 | `make gls-synth` |
