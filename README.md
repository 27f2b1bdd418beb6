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
An IEEE 1687 network of segment-insertion bits behind a private TAP
instruction reaches eight external instruments and the register-access TDR
of the memory BIST. The memory BIST with repair tests four external SRAMs
through collars, analyzes their fails for two spare rows and two spare IOs,
repairs them in the field and builds the fuse record; it holds the scan path
as a third owner of the clock controller and is reached over APB4 page 1 and
the network.

```
 TCK TMS TDI TRST                     i_chan[3:0]              o_quiesce_req / i_quiesce_ack
        │                                  │                               │
        ├─ IJTAG ─► sc_ijtag (SIB_EXT ► SIB_INST0..7) ◄──► o_ijtag_sel, o_ijtag_si, i_ijtag_so (8 instrument ports)
        │                                  │                               │
     sc_tap ──CWDATA nibbles (sc_afifo)──► sc_lpct ◄── CONFIG           sc_occ ──► o_cut_clk, o_scan_en,
        │  register access, status (sc_xhs)  │   ▲                         ▲          o_cut_rst_n
        │                                    │   └── sc_cwdec ◄─ payload   │ shift, capture,
        │                      slices ◄──────┤       (CONTROL, CODEWORD)   │ reset sequence
        │   LBIST registers                  ▼                             │
        ├──────────────► sc_lbist ──seed──► sc_ring (ring generator, phase shifter) ── load mux ──► o_chain_si[127:0]
 APB4 ──┼► sc_apb_fe ───►  │  ▲ sc_ram_1p (checkpoint table)                                          │
 i_lbist_start, i_wake_req ┘  │ signature, checkpoints                                        CUT scan chains
        │                     │                                                                     │ i_chain_so[127:0]
 o_tdo ◄┴─── STATUS ◄──── sc_misr ◄── sc_cmp (128→8) ◄── sc_xmask (16 groups, length cut-off) ◄──────┘
                                        └──► o_resp[1:0] (diagnostic mode)

 sc_fdm: 35 control-flop partitions, parity of sc_lpct, sc_cwdec, sc_xmask, sc_lbist, sc_mbist, the repair words
         and the SIB update cells, sc_occ reset timers, capture pulse count ──► o_fault, STATUS, RESULT
```

## Features

| Feature | State |
| --- | --- |
| IEEE 1149.1 TAP: 16-state controller, 8-bit IR, BYPASS, IDCODE, SAMPLE/PRELOAD and EXTEST control of an external boundary-scan register | built |
| Private TAP registers CWDATA, CONFIG, LBIST and STATUS, crossing to the core through a Gray-pointer FIFO and toggle handshakes | built |
| Resets of one clock domain alone, with synchronized reset indications and realignment of the crossings; the power-on reset clears both domains, so the TAP starts in Test-Logic-Reset without TRST | built |
| Frame receiver for LINEAR, CODEWORD, CONTROL and RESUME frames from the channels or from TDI (TAP-only patterns), CRC-16 per load, resume wait after every error | built |
| 64-bit ring generator (8 feedback taps, 16 injected bits) and 144-output phase shifter from a generated constant table | built |
| X masking of 16 groups (hold, new mask from the ring, full mask, CONTROL MASK), forced full mask and MISR hold on unloads without a response, per-chain length cut-off | built |
| XOR compactor 128 to 8 with distinct odd-weight columns, diagnostic routing to the response pins | built |
| 64-bit MISR, on-chip compare, first failing index, mismatch count | built |
| Clock controller: quiesce handshake, settle windows, single and launch-on-capture double pulses, CUT reset after a core reset and after an LBIST run | built |
| Codeword decoder (reloadable dictionary with parity, literal, run-length and control codewords, one codeword per cycle) | built |
| CODEWORD frames into the chains or into the ring injectors, runs held across a load end, the stream rate rule | built |
| In-system LBIST manager: APB4 and TAP register file, four session descriptors, quiesce timeout, wake, watchdog and stop aborts, controlled CUT reset sequence, MISR checkpoints every 256 patterns in a 256 x 64 RAM, diagnosis re-run to the first failing window, interrupt and fault line | built |
| APB4 completer front end that registers the request, page decode and the page's verdict in the setup phase, in front of the LBIST and memory BIST register pages, and answers from flops: one wait state for every read, none for a write | built |
| IEEE 1687 instrument network: private instruction IJTAG, SIB_EXT hosting eight SIBs with one external instrument port each, topology from one generated table, ICL and PDL generated from it, parity of the SIB update cells into the fault detection | built |
| Memory BIST with repair: collar, March sequencer (MATS+, March C-, March SS, checkerboard with retention, one user algorithm; four backgrounds, both address orders), compare, redundancy analysis for 2 spare rows and 2 spare IOs with six sub-analyzers in one analyzer shared by the memories, fuse record with CRC-16, repair words kept through a core reset, register file behind APB4 and a tagged register-access TDR, run control with a per-memory soft repair and verify run (`sc_mbist`) | built, verified in unit and subsystem testbenches, connected in `sc_top` with its ports, page 1, TDR, clock controller ownership and fault detection, tested through `sc_top` |
| Toggle-limited low-power shift, launch-on-shift transition test, deterministic top-up reseeding | not built |
| Fault detection over 35 partitions of 313 control flops, those of the memory BIST included, with reachable values proved by SymbiYosys, parity checks of the configuration, dictionary, mask, LBIST and memory BIST registers, of the repair words and staged repair words, of the analyzer's initial repair, result registers and analysis control and of the verify selection, the memory BIST sequencer's own checks, a second copy of the repair stage pulse, a comparison of the two CUT reset timers, and a count of the CUT clock pulses of every capture window | built |

## Contents

The RTL of `sc_top` and its units, the verification environment and the
synthesis and layout set-up are listed below. Release 1.0 is tagged `v1.0`.

| Unit | File | Function |
| --- | --- | --- |
| `sc_top` | rtl/sc_top.sv | top level, scan-path owner mux, response pins |
| `sc_tap` | rtl/sc_tap.sv | IEEE 1149.1 TAP controller, instruction and data registers, boundary-scan control |
| `sc_ijtag`, `sc_ijtag_sib` | rtl/sc_ijtag.sv, rtl/sc_ijtag_sib.sv | IEEE 1687 network built from the topology table, SIB cell, parity of the update cells |
| `sc_afifo` | rtl/sc_afifo.sv | Gray-pointer FIFO carrying CWDATA nibbles from TCK to the core clock |
| `sc_xhs` | rtl/sc_xhs.sv | toggle handshake with held data for register access and status |
| `sc_xside`, `sc_sync`, `sc_sync_rst` | rtl/sc_xside.sv, rtl/sc_sync.sv, rtl/sc_sync_rst.sv | crossing side reset and realignment, synchronizers, reset indications |
| `sc_lpct` | rtl/sc_lpct.sv | low-pin-count port and hybrid controller |
| `sc_lpct_src`, `sc_lpct_rx` | rtl/sc_lpct_src.sv, rtl/sc_lpct_rx.sv | stream nibble source, frame receiver with CRC-16 and resume wait |
| `sc_lpct_slice`, `sc_lpct_seq`, `sc_lpct_ctl`, `sc_lpct_regs` | rtl/sc_lpct_slice.sv, rtl/sc_lpct_seq.sv, rtl/sc_lpct_ctl.sv, rtl/sc_lpct_regs.sv | CODEWORD payload path, load and capture sequencer, CONTROL staging, configuration registers and status |
| `sc_crc16` | rtl/sc_crc16.sv | parallel CRC-16 update |
| `sc_cwdec`, `sc_cwdec_dict` | rtl/sc_cwdec.sv, rtl/sc_cwdec_dict.sv | codeword decoder and its dictionary with parity |
| `sc_ring` | rtl/sc_ring.sv | 64-bit ring generator and 144-output phase shifter |
| `sc_xmask` | rtl/sc_xmask.sv | unload capture, per-chain length cut-off, X masking of 16 groups |
| `sc_cmp` | rtl/sc_cmp.sv | XOR compactor, 128 chains to 8 outputs |
| `sc_misr` | rtl/sc_misr.sv | 64-bit MISR with on-chip compare |
| `sc_occ` | rtl/sc_occ.sv | clock controller, quiesce handshake, scan-path ownership, CUT reset timers |
| `sc_apb_fe` | rtl/sc_apb_fe.sv | APB4 completer front end, request and verdict registered in the setup phase, registered answer |
| `sc_lbist`, `sc_lbist_seq`, `sc_lbist_regs` | rtl/sc_lbist.sv, rtl/sc_lbist_seq.sv, rtl/sc_lbist_regs.sv | LBIST manager, session sequencer, APB and TAP register file |
| `sc_lbist_config`, `sc_lbist_table` | rtl/sc_lbist_config.sv, rtl/sc_lbist_table.sv | configuration registers and session descriptors with parity, checkpoint table port |
| `sc_lbist_seq_abort`, `sc_lbist_seq_load` | rtl/sc_lbist_seq_abort.sv, rtl/sc_lbist_seq_load.sv | start and abort detection of the sequencer, its load, capture, checkpoint and compare side |
| `sc_fdm`, `sc_fdm_part`, `sc_fdm_capture` | rtl/sc_fdm.sv, rtl/sc_fdm_part.sv, rtl/sc_fdm_capture.sv | fault detection unit, partition check, capture pulse count |
| `sc_ram_1p`, `sc_clkgate`, `sc_rst_and` | rtl/sc_ram_1p.sv, rtl/sc_clkgate.sv, rtl/sc_rst_and.sv, syn/sc_ram_1p_sg13g2.sv, syn/sc_clkgate_sg13g2.sv, syn/sc_rst_and_sg13g2.sv | RAM, clock-gate and reset cell wrappers, simulation models and SG13G2 mappings |
| `sc_mbist`, `sc_mbist_core`, `sc_mbist_ctl` | rtl/sc_mbist.sv, rtl/sc_mbist_core.sv, rtl/sc_mbist_ctl.sv | memory BIST top, its units wired together, run control |
| `sc_mbist_collar`, `sc_mbist_seq`, `sc_mbist_cmp` | rtl/sc_mbist_collar.sv, rtl/sc_mbist_seq.sv, rtl/sc_mbist_cmp.sv | collar placed at each memory, March sequencer, expected-data pipeline and compare |
| `sc_mbist_bira`, `sc_mbist_bira_sub` | rtl/sc_mbist_bira.sv, rtl/sc_mbist_bira_sub.sv | redundancy analysis shared by the memories, one sub-analyzer per order of the spares, a result register per memory |
| `sc_mbist_fuse`, `sc_mbist_regs`, `sc_mbist_tdr` | rtl/sc_mbist_fuse.sv, rtl/sc_mbist_regs.sv, rtl/sc_mbist_tdr.sv | fuse record and repair words, register file, register-access TDR |
| packages | rtl/sc_pkg.sv, rtl/sc_lbist_pkg.sv, rtl/sc_apb_pkg.sv, rtl/sc_fdm_pkg.sv, rtl/sc_mbist_*pkg.sv | shared types and encodings |
| generated tables | rtl/sc_tables_pkg.sv, rtl/sc_fdm_table_pkg.sv, rtl/sc_ijtag_pkg.sv | ring, phase shifter and compactor constants (scripts/gen_tables.py), reachable values of the fault detection partitions (scripts/fdm_reach.py), topology of the instrument network (scripts/gen_ijtag.py) |

| Verification and flow | Location |
| --- | --- |
| C reference model over DPI, encoder, compressor, LBIST and TAP models, instrument network model and PDL retargeter, memory BIST model (memories with spares and faults, March runs, sub-analyzers, exhaustive redundancy search, fuse record, run control with the repair decision of each memory) | dv/model |
| 26 unit testbenches | dv/unit |
| top-level, TAP-level and LBIST testbenches, shared `sc_top` pin interface and APB4 requester, PDL cases and instrument descriptions of the network tests | dv/tb, dv/tb_jtag, dv/tb_lbist, dv/common, dv/tests/cases |
| SymbiYosys proofs | formal |
| mutant table, waivers and eqy proofs | dv/mutants |
| fault-injection campaign | dv/campaign |
| LBIST circuit under test and its kyupy coverage flow | dv/cut, dv/coverage |
| gate-level testbench and RAM macro model | dv/gls |
| Murphi models of the retry exchange | dv/protocol |
| memory BIST subsystem testbench, model memories over DPI, and the collars and fuse box that every memory BIST testbench places | dv/mbist |
| synthesis, SDC and layout set-up | syn, syn/pnr |
| ECO script that connects the supply pins of the RAM delay cells in a layout of commit 5c38ece, run by hand outside the build and CI. `make pnr` connects them itself | syn/pnr/eco |
| C register header | include/sc_regs.h |
| ICL and PDL procedures of the instrument network, generated by scripts/gen_ijtag.py | icl/sc_ijtag.icl, icl/sc_ijtag.pdl |

## Documents

- doc/interface.rst: ports, registers, stream and codeword formats, errors and resets
- doc/verification.rst: testbenches, tests, reference model and what each target runs
- doc/design_review.rst: review findings with their fixes and covering tests
- doc/protocol.rst: the protocol models of the retry exchange and what they found
- doc/known_issues.rst: failing tests, missed targets and features not built
- doc/mbist.rst: the memory BIST units, repair word, March encoding, redundancy analysis, fuse record, run, registers and TDR
- doc/mbist_model.rst: the memory BIST reference model and its fault classes
- doc/coverage.rst: the LBIST circuit under test, its scan stitching and the kyupy coverage flow
- dv/coverage/results.rst, dv/campaign/results.rst and dv/campaign_mbist/results.rst: generated results of the coverage flow and of the fault-injection campaigns of LBIST and of the memory BIST
- include/sc_regs.h: register map for tester and host software

## Running

The test command, which CI runs on a clean clone through `.ci/run`, is:

```
make -j8 coverage formal mutants test lint elab
```

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the shipped file lists, with the waivers in rtl/lint |
| `make elab` | Yosys reads the whole design and fails on any unintended latch, combinational loop, undriven or multiply driven net |
| `make test` | unit tests, the reference model self-tests (scan path and LBIST), the polynomial check, the encoder and compressor samples, the table and register header checks, the top-level, TAP-level and LBIST tests, the instrument network model self-test and the network tests written in PDL, the memory BIST model self-tests, unit tests and subsystem tests, the gate-level tests of the `make synth` netlist, the slack checks of `make synth` (`make synth-check`) and of `make mbist-syn`, the OpenOCD scan, the fault-table hash, the functional test of the LBIST circuit under test, a short sample of its kyupy coverage flow, an LBIST session through `sc_top` on its netlist and a 200-flip sample of the fault-injection campaign |
| `make coverage` | the unit, top-level, TAP-level, LBIST and memory BIST testbenches rebuilt with Verilator line and branch coverage and merged, with the exclusions of dv/coverage_waivers.txt and the cover points of the corner cases. It fails below 90% or on an unhit cover point |
| `make formal` | SymbiYosys proofs of the FIFO, the handshakes, the clock controller, the nibble source, the instrument network and the memory BIST sub-analyzers against an exhaustive search, and the same properties as SVA in Verilator |
| `make mutants` | the committed mutant table, each row a target `mutant-<id>` that runs its catching test on its own copy of rtl/ in its own build folder, side by side under `make -j`, and the eqy proofs of the waived rows |
| `make encoder-full` | the encoder target on 500 patterns per density |
| `make synth` | Yosys synthesis for IHP SG13G2 with the checkpoint RAM macro, OpenSTA timing at the slow corner, then the same synthesis and timing of `sc_mbist_collar` at its default widths (12 address and 64 data bits, the widest of the four memories in both, so every memory's collar is a part of it) from syn/sc_mbist_collar.sdc, and a check of the netlist (syn/check_netlist.py) that fails when a copy check or its comparison, or a flop of a fault detection partition, has been merged or lost, when one flop holds an even number of the bits of a parity group, or when the first stage of a synchronizer is fed by anything but a flop, a constant or a port |
| `make mbist` | the memory BIST subsystem tests, one build, a list of the failures at the end |
| `make mbist-detection` | single faults of every class under every built-in algorithm on each of the four memories, RTL against the model, in twelve targets `mbist-detection_m<memory>_<part>` (three parts of the classes per memory) to run side by side under `make -j`; `mbist-detection_m<memory>` sums the parts of one memory; part of `make test` |
| `make top-mbist` | the memory BIST tests through `sc_top` in the short build of the top-level testbench, with collars, model memories and a fuse box on its ports, also part of `make top` and `make test` |
| `make mbist-syn` | Yosys synthesis of `sc_mbist` alone for IHP SG13G2 and OpenSTA timing at the slow corner against syn/sc_mbist.sdc |
| `make gls-synth` | gate-level simulation of the `make synth` netlist in Icarus Verilog: TAP, LINEAR and CODEWORD patterns, a CRC error with RESUME, an LBIST session and a power-up without TRST, against the reference model |
| `make gls` | the same tests on the synthesized netlist of `make pnr`, and on its routed netlist if the route has written it (`GLS_PNR_RESULTS` names another layout run) |
| `make gls-final` | the same tests on the routed netlist of `make pnr` alone, failing when it does not exist |
| `make pnr` | the OpenROAD flow for IHP SG13G2 on the whole `sc_top` at full size with the RAM macro, from syn/pnr/config.mk and syn/sc_top.sdc, then `make pnr-check`, `make gls` and `make pnr-collar`; fails if any fails |
| `make pnr-collar` | the OpenROAD flow on `sc_mbist_collar` at its default widths, from syn/pnr/collar/config.mk and the SDC of `make synth`, then the checks of `make pnr-check` on its reports (`make pnr-collar-check`); the collar has no gate-level test of its layout netlist |
| `make pnr-check` | reads the reports of `make pnr` and fails on negative setup or hold slack at either corner, in a listed path group or over all paths, a worst path outside the listed groups, a clock whose period, edges or port differ from syn/sc_top.sdc, a port other than a clock port without a minimum and a maximum delay against a clock, an unconstrained endpoint other than a clock port, a DRC marker, an unrouted net, an unplaced macro, or a maximum slew, capacitance or fanout violation in the final report (a missing count fails too), then runs the netlist check of `make synth` on the flow's synthesized netlist, with the names of the registers taken from the design of `make synth`, which it runs first if that design is missing |
| `make fdm-table-check` | reruns the SymbiYosys reachability flow and compares it with the committed table |
| `make model` | the Murphi models of the frame, CRC and RESUME exchange, with Rumur |
| `make lbist-coverage` | kyupy stuck-at fault simulation of the range-FFT butterfly and decimation filter under 16,384 LBIST loads, writing dv/coverage/results.rst |
| `make fault-campaign` | 10,000 single flips in the control flops during LBIST sessions, writing dv/campaign/results.rst |
| `make fault-campaign-mbist` | 2,000 single flips in the memory BIST control flops during memory BIST runs through `sc_top`, writing dv/campaign_mbist/results.rst |
| `make lbist-signature` | the expected MISR signature of an LBIST session on that circuit (`LBIST_SEED`, `LBIST_PATTERNS`, `LBIST_GROUP_MASK`) |

Verilator 5.052, slang, Yosys 0.69 with SymbiYosys and eqy, OpenSTA, Icarus
Verilog 13, OpenOCD, GCC, Python 3 with `galois`, `kyupy` 0.0.5 and `numba`,
and the IHP SG13G2 PDK under `$PDK_ROOT` (for `make synth`, the cell models of
the coverage flow and the gate-level simulation) are expected. `make model`
also needs Rumur, and `make pnr` the OpenROAD flow under `$FLOW_HOME`.

## Measured results

Each figure names the make target that measured it. Figures marked (1.0) were
measured on the RTL of release 1.0 and have not been rerun on the current
RTL. Every other figure was measured on the current RTL, except the layout
figures of `sc_top`, which come from layout run 16 on commit 43b52d0, before
the last change of the LBIST sequencer (known issue). The layout and gate-level details are in
*Verification*, sections "Layout" and "Gate-level simulation".

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Patterns encoded at 2% care bits, L = 1,200, W = 8 | at least 95% | 500 of 500 (100.0%) (1.0) | `make encoder-full` |
| Patterns encoded at 3% care bits | at least 80% | 445 of 500 (89.0%) (1.0) | `make encoder-full` |
| Linear pattern period with continuous channels, L = 1,200, C = 5, W = 8 | at most L + C + 8 = 1,213 shift cycles | 1,213 shift cycles | `make top-long-period` |
| Backpressure cycles of the decoder and the receiver on worst-case continuous CODEWORD streams | 0 | 0 (decoder), 0 (receiver) | `make unit-cwframe` |
| Compression of ATPG-like sets at 2% care bits, zero and repeat fill (decoded bits over stream bits, headers and IDLE included) |  | 4.66 and 1.36 | `make compress-sample` |
| LBIST stuck-at coverage of the range-FFT butterfly and CIC decimator (1,244 scan cells, 91,036 uncollapsed faults) in 16,384 patterns, seed `64'h5eed_0000_0000_0001` | at least 90% | 98.78% (1,107 undetected, listed in *LBIST stuck-at coverage results*) (1.0) | `make lbist-coverage` |
| Single flips in the control flops during LBIST sessions that changed the outcome and ended in a reported pass (10,000 flips, seed `flips`) | at most 1% | 3 of 5,995 (0.05%), none on a defective CUT, listed in *Fault-injection campaign results*; every run ended, 16 without a verdict | `make fault-campaign` |
| Single flips in the memory BIST control flops during runs that changed the outcome and ended in a reported PASS or REPAIRED (2,000 flips, seed `mbist-flips`) | at most 1% | 1 of 1,574 (0.06%), none on a defective memory, listed in *Memory BIST fault-injection campaign results*; every run ended, 2 without a verdict | `make fault-campaign-mbist` |
| Line and branch coverage of rtl/sc_top.f and rtl/mbist.f over the unit, top-level, TAP-level, LBIST and memory BIST testbenches, exclusions in dv/coverage_waivers.txt | at least 90% each, every cover point hit | 98.9% lines, 98.4% branches, every cover point hit | `make coverage` |
| SymbiYosys proofs of the FIFO, handshakes, clock controller, nibble source, instrument network, memory BIST sub-analyzers and collar select (abc pdr without its anytime schedule, or k-induction; unbounded) and their SVA in simulation | all pass | 20 of 20 proofs, 8 of 8 cover tasks, 7 of 7 SVA testbenches | `make formal` |
| Mutants of the committed table, four draws, killed by their catching tests | all, at most two waived | 71 of 73 rows killed in `.ci/run`, M10 and M46 waived as equivalent by eqy, no survivor | `make mutants` |
| Reachable-value table of the fault detection partitions rebuilt by the SymbiYosys flow | equal to the committed table | 35 partitions, equal to the committed table (3,534 s with two jobs on a loaded machine) | `make fdm-table-check` |
| Memory BIST operations of a fault-free March C- run over the four memories (10,496 words) | one operation per cycle, 10 per word, no gap | 104,960 operations, 10 per word, no gap between operations, elements or memories | `make mbist` |
| Memory BIST operations at the `sc_top` pins, fault-free March C- and March SS runs over the four memories | one operation per cycle, 10 and 22 per word, plus a fixed latency | 104,960 and 230,912 operations in as many consecutive cycles, 10 and 22 per word; the first operation 6 cycles after the first cycle in which `o_quiesce_req` and `i_quiesce_ack` are both high, `o_irq` 10 cycles after the cycle of the last operation, both counted from one cycle to the other, in both runs | `make top-short-mbist_rate` |
| SymbiYosys proof that `sc_mbist` raises no collar test select and no test request without the grant and the quiesce acknowledge (the clock controller's grant implies the acknowledge in `make formal-sc_occ-ownership`) | proved, and the same property as SVA in simulation | proved by k-induction at depth 2 (unbounded) in 15 s in `.ci/run`, a test request covered in 8 steps; the SVA is bound into `sc_mbist` in every top-level and subsystem test | `make formal-sc_mbist_select-select`, `make formal-sc_mbist_select-cover`, `make top-mbist` |
| Redundancy analysis of the RTL against the model's exhaustive search, 10,000 random fail maps per memory geometry (cells, rows, IOs, mixed, a third from a fuse repair, a third with faulty spares) | equal decision in every map | 40,000 of 40,000 equal, four memories to a run of the shared analyzer, repair word and every sub-analyzer's overflow equal after every fail word | `make unit-mbist_bira` |
| Repaired memories passing the verify run, model over the same 40,000 maps, and RTL subsystem over 46 random maps | every repaired memory passes | every repaired map passes in the model; 46 of 46 subsystem maps with results and repair words equal to the model | `make model-mbist`, `make mbist` |
| Single faults of the memory model in each of the four memories (11 classes, 12 faults each per memory) under every built-in algorithm, RTL against the model's own run | the RTL detects exactly the model's faults, March SS every static single fault | 528 of 528 runs agree on each memory, 12 of 12 in every class and algorithm; March SS 120 of 120 static faults and 0 of 12 retention faults (known issue) on each memory, the checkerboard 12 of 12 retention faults | `make mbist-detection` (`make mbist-detection_m0` to `mbist-detection_m3` per memory) |
| `sc_mbist` alone at the slow corner, before placement | 80 MHz (12.5 ns) | 27,103 cells (2,349 flops), 356,523 um2, worst setup slack +1.614 ns (`i_occ_grant` to `o_test_select`, between two port budgets), +3.174 ns from PENABLE to the APB4 verdict, +3.786 ns between flops, hold +0.173 ns; the APB4 page and the resets have the budgets of their drivers and loads in `sc_top` | `make mbist-syn` |
| Murphi models of the frame, CRC and RESUME exchange | every model as expected | 9 of 9 as expected (3 pass, 6 with one rule changed fail with the expected counterexample) (1.0) | `make model` |
| Core clock at the slow SG13G2 corner (1.08 V, 125 C), before placement, with the memory BIST | 80 MHz (12.5 ns) | worst setup slack +2.477 ns (`i_quiesce_ack` to the pattern count of the LBIST sequencer); the APB4 answer leaves flops; hold +0.024 ns at the RAM macro inputs, behind one delay cell each; the CUT and collar ports are timed in the core clock | `make synth` |
| TCK at the slow corner, before placement | 20 MHz (50 ns) | worst setup slack +2.486 ns (to `o_ijtag_sel[0]`), hold +0.273 ns; reset recovery +7.025 ns (+12.793 ns for the TAP-domain reset), removal +0.325 ns | `make synth` |
| Crossings between the core and TAP clocks, bounded by 12.5 ns, before placement | no negative slack | +4.863 ns | `make synth` |
| Cells after synthesis (flops), with the 256 x 64 RAM macro and the memory BIST |  | 69,073 (9,100), 1,138,356 um2 | `make synth` |
| Setup after detailed routing, slow corner, WNS and TNS per clock | no negative slack at 80 MHz core and 20 MHz TCK | core +0.115 ns, TCK +0.800 ns, crossings +2.813 ns, reset recovery +5.201 ns; TNS 0 in every group | `make pnr` |
| Setup after detailed routing, fast corner, WNS and TNS per clock | no negative slack | core +4.480 ns, TCK +2.929 ns, crossings +8.663 ns, reset recovery +6.468 ns; TNS 0 in every group | `make pnr` |
| Hold after detailed routing, WNS per corner | no negative slack, RAM inputs included | slow +0.118 ns, fast +0.062 ns over all paths, the chain and collar ports timed against the core clock at `o_cut_clk` included; TCK, crossings and recovery met at both corners | `make pnr` |
| Layout of the whole `sc_top` at full size, 1,860 um die | every net routed, no DRC violation, macro placed | 104,285 standard cells with 9,205 flops and the RAM macro, 1,530,044 um2 at 46.3% of the core, 0 route violations, 0 DRC markers, 0 antenna violations, 0 unrouted nets, 1 of 1 macro placed; 106 min | `make pnr` |
| Maximum slew, capacitance and fanout violations of the layout | none | 0, 0 and 0 in the final report | `make pnr` |
| Layout of `sc_mbist_collar` at its default widths, 220 um die, slow and fast corners | every net routed, no DRC violation, no negative slack, no electrical rule violation | 1,296 cells with 144 flops, 20,702 um2 at 66.3%, 0 route violations, 0 DRC markers, 0 antenna violations; setup +1.135 ns slow and +1.787 ns fast, hold +0.440 ns slow and +0.189 ns fast; 1 fanout violation, the clock root buffer with 16 loads, missed (known issue) | `make pnr-collar` |
| `sc_mbist_collar` at the slow corner, before placement | 80 MHz (12.5 ns) | 493 cells (144 flops), 11,659 um2, setup +1.988 ns (`i_func_addr` to `o_mem_addr`), hold +0.265 ns | `make synth` |
| Gate-level tests from X in Icarus Verilog, `make synth` netlist | all pass, every control output known after reset | 6 of 6 | `make gls-synth` |
| Gate-level tests of the layout netlists (`1_2_yosys.v` and the routed `6_final.v`), run by `make pnr` | all pass, every control output known after reset | 12 of 12 on layout run 16, the power-up without TRST included | `make gls` |
| .ci/run on a clean clone with an empty HOME, `make -j8 coverage formal mutants test lint elab` on an eight-core machine | half an hour for the six targets | passed in 61 min 23 s (3,683 s) beside a layout run, coverage 98.9% lines and 98.4% branches, 268 test targets, 20 proofs, 8 cover tasks and 7 SVA runs, 71 of 73 mutant rows killed with 2 waived; over the aim (known issue) | `.ci/run` |
