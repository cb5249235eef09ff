# Merenguix-PTR

Merenguix-PTR is an inline pre-trade risk gate in SystemVerilog. It sits between a strategy engine and an order-entry TCP engine and checks every order, cancel and replace at one order per clock at 390.625 MHz. Orders are checked against a price collar scaled by each instrument's live volatility, fat-finger limits, per-account exposure, share limits per security across venues, duplicate client order IDs and rate throttles, and are then released unchanged or answered with a reject message. Multi-leg orders of two to four legs are checked leg by leg and accepted or rejected as one. Execution reports release the exposure that orders reserved, and trade and quote updates drive the collar. Status messages from the feed handler carry each listing's state under a limit-up and limit-down plan, and orders are checked against the published band in continuous trading, against an auction collar that the gate computes, and are refused while the listing is halted. Accounts belong to self-trade groups, and a new order, replace or leg whose price would cross a resting order of another account of its group on the same instrument and the opposite side is rejected.

```
 ord_in[i] ─► mrg_ord_rx ─► mrg_ref ─► mrg_collar ─► mrg_leg lane part
                                                             │
                     ┌───────────────────────────────────────┘
                     ▼
                     mrg_dec serializer ─► mrg_oid, mrg_leg table ────┐
                                       ─► mrg_thr ────────────────────┼─► commit ─► mrg_dec release ─► ord_out[i] / rej_out[i]
                                       ─► mrg_expo, mrg_pos, mrg_stp ─┘
 rpt_in[j] ─► mrg_exec ─► merge ─► mrg_oid, mrg_leg table ─► amounts ─► mrg_expo, mrg_pos
                                          └──► level references removed ─► mrg_stp
 md_in[m]  ─► mrg_vol ─► variance ─► mrg_band ─► mrg_ref bands
                    └──► mrg_luld status table ─► auction collar ─► mrg_ref plan entries
 s_axil    ─► mrg_cfg ─► table commits, kill, counters
```

## Features

- Two builds from one configuration record: small (one lane of each kind, 2,048 instruments, 64 accounts, 8,192 open orders) and large (four order and report lanes, two market-data lanes, 16,384 instruments, 1,024 accounts, 65,536 open orders).
- Fixed 32-byte messages on 64-bit AXI4-Stream lanes, AXI4-Lite registers with staged, atomic table commits, 64-bit counters.
- Volatility band per instrument: cumulative warm-up, then an exponentially weighted variance with alpha = 2^-k per class, floor square root, class scaling and clamp.
- Collar, maximum quantity and maximum notional checks, per-account exposure with check-and-reserve in serial lane order, a four-bank hashed open-order table with duplicate-ID rejects and order lifecycle, session and account token-bucket throttles, and a kill switch.
- Multi-leg orders: two to four legs on one lane, each checked against its own instrument's band and fat-finger limits, one commit for the group with both exposure sides and n throttle tokens, per-leg releases by execution reports, a leg timeout, and the outcomes of all legs released back to back.
- Positions across venues: every instrument names its security, and each security has a maximum long and a maximum short in shares, checked for every order, replace and leg in the one commit against the open buy, open sell and position summed over every venue and account. Outside fills (report type 0x26) move positions for fills from venues the gate does not route, and a staged share read returns a security's position and open quantities.
- Limit-up and limit-down bands tied to auction state: status messages (type 0x32) with the states NONE, CONTINUOUS, AUCTION and HALTED, the published edges taken as they are, an auction collar per class that widens with each extension and is rounded to the nearest tick, the reasons HALTED, LIMIT_UP and LIMIT_DOWN for every new order, replace and leg, a per-instrument flag that fails closed until the first status after a reset, and an auction gap in the volatility state that keeps auction prints out of the variance. The volatility band is checked in every state.
- Self-trade prevention across accounts: a self-trade group and a previous group per account, eight level slots per instrument in four banks of two, each holding a group, side, price and a count of the open orders and legs that refer to it, the reasons SELF_TRADE and STP_LEVELS for every new order, replace and group (legs of one group that cross each other included), releases of every reference by the execution reports, and a staged read of an instrument's eight slots. Cancels are never checked, and the gate cancels nothing.
- One fixed pass latency for accepts and rejects.
- Registered ports: every ready and valid comes from a register, and no input reaches an output through logic alone.

The specification is [doc/interface.rst](doc/interface.rst). The design is described in [doc/design.rst](doc/design.rst), and the review of the architecture and its fixes in [doc/design_review.rst](doc/design_review.rst). The verification environment and the test plan are in [doc/verification.rst](doc/verification.rst). Software finds the register map in [sw/mrg_regs.h](sw/mrg_regs.h).

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | RTL, file lists (`core.f` shared, `small.f`, `large.f` and `pnr.f` per build), library in `rtl/lib/`, lint waivers. The three build tops share one port list, `rtl/mrg_build_ports.svh`, sized by each top's configuration, so each build's file list adds `+incdir+rtl`. |
| `dv/` | reference model (`dv/model`), top-level testbench (`dv/tb`), unit testbenches (`dv/unit`), scripts |
| `doc/` | specification and design documents |
| `syn/` | constraints and layout settings |
| `sw/` | register header |
| `tools/` | commands of the simulator, synthesis, equivalence checker and router (see [tools/README.rst](tools/README.rst)) |

## Running

Test command (also run by CI through `.ci/run`):

```
make -j$(nproc) formal-first mutant-base mutants coverage formal lint test elab
```

`formal-first` is the first task of `FORMAL_RUNS` (`dec.groups`, one of the longest), named first so that a parallel make starts it first. `mutant-base` runs the tests that the mutants use, and the mutant runner takes their results on the unmodified design from it instead of running them a second time.

| Target | What it runs |
| --- | --- |
| `lint` | Verilator `-Wall` and slang on both builds and on the library |
| `test` | the unit testbenches, every top-level test on the small build (register-file macros) and on the large build (every RAM in flops, see [doc/verification.rst](doc/verification.rst)) with the SVA checkers of `dv/formal` bound in, the model's own test and the NumPy check, ending with a line `N passed, N failed` |
| `elab` | both builds read as synthesis does, refusing latches, combinational loops, undriven or multiply driven nets and any path from an input port to an output port through logic alone |
| `coverage` | the top-level tests of the large build (less its throughput runs) and the unit tests `tb_mrg_expo`, `tb_mrg_pos` and `tb_mrg_stp` under Verilator, which reach every point that all tests reach (see [doc/verification.rst](doc/verification.rst)), merged line and branch points of `rtl/` per unit, and the count of every cover point of the testbench. It fails below 90% in any unit or in total, and on a cover point that no test hits. Exclusions and their reasons are in [dv/coverage_exclusions.txt](dv/coverage_exclusions.txt). |
| `formal` | the SymbiYosys jobs of `dv/formal` (see [dv/formal/README.rst](dv/formal/README.rst)), every induction and cover at its full depth, and four bounded checks at a lower depth than at sign-off: the exposure sum to 24 of 26 cycles, with groups to 18 of 24, the share sum to 18 of 19, and the self-trade references with groups to 20 of 22. An undecided induction, an unreached cover, a time-out or a tool error fails it. |
| `mutants` | the 138 deliberate test bugs of `dv/mutants/mutants.tsv` (34 drawn in the first two draws, 36 added for multi-leg orders, 24 for share limits, 20 for the plan bands and 24 for self-trade prevention, and the eight rows that had left the table brought back on the lines that now do their jobs), each applied to a copy of `rtl/` and run against its own test (see [dv/mutants/README.rst](dv/mutants/README.rst)) |

The sign-off targets run outside CI: `synth` (the full large build), `pnr` (synthesis, layout and equivalence of the reduced build, then `gl-test` and `gl-xstart`), `gl-test` and `gl-xstart` on their own (the small build's netlist), and `formal-signoff` (the four bounded checks that CI runs at a lower depth, at their full depth). The layout flow runs serially inside `make pnr` whatever its `-j`, and the proofs beside it run in parallel. Which tool runs each step, and how long each took, is listed in [tools/README.rst](tools/README.rst). The test plan and the cover points are described in [doc/verification.rst](doc/verification.rst).

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Pass latency, last beat in to first beat out, accepts and rejects | one fixed value, at most 24 cycles | 20 cycles from the `tlast` transfer at the port for every four-beat message, in every top-level test on both builds without output backpressure: 1,354,930 outcomes over 195 runs, with outcome `i` of a unit at 20 cycles plus `4i` from its closing `tlast`, and 200,004 of 200,004 in the throughput run. A held runt, or a longer message that was part way in at a leg timeout, leaves 21 to 23 cycles after its `tlast` transfer behind a single message (`malformed`) and 23 to 35 behind a group (`legs_pacing`), measured on runts only, see the known issues | `make test` (`legs_next_latency` and the port check of every test) |
| Large-build throughput | four lanes each sending one order every four cycles, with full-rate reports and market data, no ingress backpressure | 200,000 orders in 200,036 cycles, no ingress backpressure | `make test` (`top_throughput_large_1`) |
| Large-build throughput with share checks | as above, with share limits enabled on every security, outside fills and busy report lanes | 200,000 orders in 200,002 cycles, no ingress backpressure, 200,004 of 200,004 messages at a latency of 20 cycles, on commit `368bd42` | `make test` (`top_pos_throughput_large_1`) |
| Large-build throughput with statuses | as above, with one market-data message in ten a status, and statuses seen within 40 cycles | 200,000 orders in 200,065 cycles, no ingress backpressure, every latency 20 cycles, every status's plan entry in force for orders 36 or 37 cycles after its last beat | `make test` (`top_luld_throughput_large_1`) |
| Large-build throughput with self-trade groups | as above, with self-trade groups on the accounts | 200,000 orders in 200,001 cycles, no ingress backpressure, every one of 200,000 outcomes at a latency of 20 cycles, with 25,633 `SELF_TRADE` and 45,171 `STP_LEVELS` rejects | `make test` (`top_stp_throughput_large_1`) |
| Level visibility | a report's removal of a level reference seen by orders with `I >= R + 16`, and not before; every earlier commit seen exactly | orders at `I = R + 15` rejected by the level that the report removes and at `R + 16` accepted, for six kinds of report on every lane of the large build, and two commits on one instrument at every distance from 0 to 12 cycles | `make test` (`top_stp_race_1`, `top_stp_race_large_1`, `top_stp_distance_large_1`) |
| Level read | the write response of `STP_READ` at `T + 5 <= W <= T + 10`, the snapshot counting the commits with `C <= W - 4` and the reports with `R <= W - 21` | every read of every self-trade test within the bound and equal to the model's snapshot, the four edges of the counting hit in `stp_read` on both builds | `make test` (`top_stp_read_1`, `top_stp_read_large_1`) |
| Multi-leg release | outcome `i` of a group or sequence unit leaves from `A_last + 20 + 4i`, back to back on one output | 40,000 of 40,000 outcomes at that cycle with groups on all four lanes (30,542 at index 0, 4,711 at 1, 3,186 at 2 and 1,561 at 3), 9,458 of them legs held for their group, and 37,824 lane cycles (19.1%) in which the lane waited before a fourth beat, which the lane's hold gives after a unit of several outcomes. On one lane of the small build, 20,000 messages with every outcome at that cycle and 25.0% of lane cycles held | `make test` (`top_legs_throughput_large_1`, `top_legs_rate_1`) |
| Ingress readiness | `ord_in_tready` low only for initialization, a held runt, the hold before a fourth beat and egress room, in the cycles the specification gives | predicted from the rule and matched on every cycle of every top-level test of both builds, with random output backpressure in `backpressure`, `random` and their large copies (20,205 lane cycles predicted low for egress room in `backpressure.1`) | `make test` |
| Combinational paths from an input port to an output port | none | none in either build (29 input and 19 output ports) | `make elab` |
| Market-data visibility | every order arriving more than 40 cycles after the update | every order with an arrival cycle at least 34 cycles after the update's merge, which is at most 37 cycles after its last beat | `make test` (`top_band_live_1`) |
| Plan-entry visibility | a status or a re-band of an instrument in auction seen by orders with `A >= U + 34`, and not before | orders at `A = U + 33` checked against the old entry and at `U + 34` against the new one after statuses of every state, and a status and an order on one instrument in the same cycle, on every lane of the large build | `make test` (`top_luld_race_1`, `top_luld_race_large_1`) |
| Auction collar | bit for bit as specified, rounded at halves up, with the minimum width and saturation | every plan write and its cycle equal to a 64-bit reference in `tb_mrg_luld` (in the large run 76 writes at exactly one half, 66 one below, 3,048 saturated fractions, 5,078 saturated low and 6,995 saturated high edges, 5,903 at the minimum width), and every top-level outcome equal to the model's | `make test` (`tb_mrg_luld`, `tb_mrg_luld_large`, `luld_edges`) |
| Re-collar after a class commit | every instrument in auction re-collared within the sweep bound of `2 * instruments + 40` cycles | on the large build the last of 32 instruments in auction spread over the range was re-collared at `W + 32,200`, against 32,808 | `make test` (`top_luld_class_large_1`) |
| Share visibility | a report's share and position effect seen by orders with `R + 16 <= I`, and not before | orders at `I = R + 15` checked without the effect and at `R + 16` with it, for cancelled reports, outside fills and a group's cancel, on both builds, and on four lanes in one cycle on the large build | `make test` (`top_pos_race_1`, `top_pos_race_large_1`) |
| Share read | the write response of `SEC_READ` at `T + 5 <= W <= T + 10`, the snapshot counting the commits with `C <= W - 4` and the reports with `R <= W - 21` | every read of every top-level test within the bound (471 reads in the CI run of `368bd42`, at `W - T` of 5, 6 and 7) and its six registers equal to the model's snapshot at `W`, the four edges of the counting hit in `pos_read` on both builds | `make test` |
| Sigma against double precision after warm-up | within 1% or one tick, across auctions as well | worst case 0.4% of the allowance over 2,773 trades without statuses. With auctions, halts, late prints and reopenings, worst case 0.4% of the allowance over the trades after a reopening (772 on the small build, 1,033 on the large and 48,494 in a series from the model), and every print in a gap left the variance unchanged | `make test` (`vol_numpy`) |
| Floor square root | r^2 <= x < (r+1)^2 | 22,291 values, boundary sweep and random, none outside | `make test` (`tb_mrg_band_sqrt`, `vol_numpy`) |
| Open-order table fill | committed count with random IDs, no set-full reject | 8,192 random IDs, no `TABLE_FULL` | `make test` (`tb_mrg_oid`) |
| Line and branch coverage of `rtl/`, and the testbench's cover points, over every unit and top-level run under Verilator | at least 90% of line and of branch points in each unit and in total, every cover point hit | 99.8% of line points (977 of 979) and 99.9% of branch points (1,049 of 1,050) in total and 149 of 149 cover points hit in the two-core CI run of `ccc9552`, the library 100% of 14 line and 22 branch points. 99.8% of line points (973 of 975) and 99.9% of branch points (1,045 of 1,046) in total and 149 of 149 cover points hit in the two-core CI run of `8f78be5`, `ord_rx` 100% of 31 line and 34 branch points. 99.8% of line points (838 of 840) and 99.9% of branch points (919 of 920) in total in the CI run of `5b69a4d`, every unit at least 98.6% (`luld` 100% of 25 line and 42 branch points), 120 of 120 cover points hit. On `23fe02a`, which declares the fifteen plan cover points as cover properties, `make -j7 coverage` gave the same line and branch figures and 135 of 135 cover points hit | `make coverage` |
| Formal proofs at small sizes | ordering, exposure and band properties proved | serializer order (two lanes, depth 24) and egress proved by k-induction, no accepted order outside its committed band, and no new order, replace or leg passing its lane check beyond the plan edges in force at its arrival or in `HALTED` (or `UNKNOWN` with `PLAN_REQUIRED`), proved by k-induction at depth 14 with 38 covers reached, reserved exposure equal to the sum over open orders to a bound of 24 cycles from reset in CI and 26 at sign-off, every cover reached, including a whole order lifecycle with a second order on the account in cycle 29. With two-leg groups, the ordering properties to a bound of 29 cycles and the exposure sum to 18 cycles from reset in CI and 24 at sign-off (its invariants in every cycle to 18), and covers of accepted and rejected groups, a fill of one leg and a cancel of a group with a leg partly filled. Per security and side, reserved less released shares equal to the share reservations of the open entries in every cycle to 18 cycles from reset in CI and 19 at sign-off, with its cover reaching a share reject and a fill and a cancel that release shares. `make formal` passed with 30 of 30 runs in the two-core CI run of `ccc9552`, with 22 of 22 runs in the CI runs of `368bd42`, `98340d1` and `5b69a4d`, and `make formal-signoff` with 3 of 3 on `9326df4`, which changes no formal file | `make formal`, `make formal-signoff` |
| Mutants | every row killed or proved equivalent, at most two waived | of the 138 rows, in the two-core CI runs of `ccc9552` and of `8f78be5`: 116 killed, 20 proved equivalent and 2 waived (m123 and m133), none open. Of the 114 rows, in the CI run of `5b69a4d`: 98 killed by their tests and 16 proved equivalent (13 by eqy, m49, m75 and m110 by SymbiYosys on a miter of both designs), none waived and none open. Draw 6 put 20 rows on the lines of the plan bands, ten of them in `mrg_luld` | `make mutants` |
| Full-size synthesis of the large build `mrg_large` at the slow corner | no negative slack | on commit `7828739`, 1,280,660 cells (130,280 registers) and 28,952 register-file macros, +41.0 ps by the synthesis estimate of the layout, worst path in `mrg_pos` from `u_ord.security_q` to `u_ord.forward_sum_q`. With ideal clocks and unbuffered nets the worst endpoint is at -331.8 ps. On the RTL with the fourth-beat hold (`2695bac`) 1,280,495 cells and +45.0 ps, on the self-trade RTL (`8bf841d`) 1,279,239 cells and +49.0 ps | `make synth` |
| Layout of the reduced build `mrg_pnr` (one lane each, 64 instruments, 16 accounts, 64 open-order sets per bank, 16 leg records, 16 securities) at 390.625 MHz | every net routed, no router violation, no negative setup or hold slack at the slow and fast corners | met on commit `7828739`, in one run of `make pnr` from a clean clone: 660,367 cells after synthesis and 476 register-file macros, 867,161 cells after layout, 827,690 of 827,690 nets routed, 0 router violations, setup slack +54.45 ps (slow) and +1,055.47 ps (fast), hold slack +35.29 ps and +13.37 ps. The margin on paths from input ports is small, see the known issues | `make pnr` |
| Equivalence of the routed reduced build with its RTL | every proof passes | met on commit `7828739` in the same run: the routed netlist against the synthesized one in 22 s, the nineteen unit modules against their RTL at `CFG_PNR` (the longest `mrg_vol_var` 65 s, `mrg_cfg` 52 s, `mrg_exec` 47 s, `mrg_expo` 45 s and `mrg_stp` 43 s) and the top level in 4 s | `make pnr` |
| CI run time, `.ci/run` in a fresh clone with an empty `HOME` | half an hour on 8 cores, and within 100 minutes on 2 cores | not met on 2 cores by the last run: 147.6 minutes on 2 cores (`taskset -c 0,1`) with nothing else on the machine, on commit `ccc9552` with the RAM wrapper's read ports and the layout settings (291 CPU-minutes), passing with `221 passed, 0 failed`, `formal: 30 passed, 0 failed`, 138 mutant rows (116 killed, 20 proved, 2 waived), 99.8% line and 99.9% branch points and 149 of 149 cover points, see the known issues; 80.5 minutes on 2 cores (`taskset -c 0,1`) with nothing else on the machine, on commit `8f78be5` with the fourth-beat hold of the order lane (159 CPU-minutes), passing with `221 passed, 0 failed`, `formal: 30 passed, 0 failed`, 138 mutant rows (116 killed, 20 proved, 2 waived), 99.8% line and 99.9% branch points and 149 of 149 cover points; 94.7 minutes on 2 cores (`taskset -c 0,1`) with nothing else on the machine, on commit `a364afa` with self-trade prevention and the cuts to coverage, simulator threads and proved mutant rows (187 CPU-minutes), passing with `219 passed, 0 failed`, `formal: 30 passed, 0 failed`, 138 mutant rows (116 killed, 20 proved, 2 waived), 99.8% line and 99.9% branch points and 149 of 149 cover points; 45.8 minutes on 8 cores with nothing else on the machine, on commit `163ae71` with self-trade prevention (354 CPU-minutes), passing with `214 passed, 0 failed`; 36.9 minutes on 8 cores with nothing else on the machine, on commit `5b69a4d` (284 CPU-minutes), passing with `184 passed, 0 failed`, and 41.8 minutes on `98340d1`. On 2 cores (`taskset -c 0,1`) with nothing else on the machine, 95.7 minutes on commit `96c35e3`, which marks release 1.3 (190 CPU-minutes), passing with the same counts (see [tools/README.rst](tools/README.rst)) | `.ci/run` |
| Gate-level test of the small build's netlist | passes, scored by the model | `smoke`, 303 of 303 outputs matched, on commit `7828739` in the same run. On the netlist of an earlier multi-leg commit, the thirteen multi-leg tests of the small build passed as well, `legs_random` with 10,000 of 10,000 outputs matched | `make pnr`, `make gl-test` |
| Netlist started from unknown values | every control output known from the first clock in reset, initialization done | on commit `7828739`: the small build's netlist in the same run, with no unknown `tvalid`, `tready`, `tlast`, AXI4-Lite valid or ready, every ingress ready after 2,051 cycles and `STATUS` reading initialization done. The reduced build's synthesized and routed netlists were each ready after 67 cycles (`GL_BUILD=pnr`) | `make pnr`, `make gl-xstart` |

The layout, its timing and the equivalence proofs run on the reduced build `mrg_pnr` (configuration `CFG_PNR`), because the small and large builds exceed the size the layout flow handles, and the 128x64 register file, which only they use, left M4 end-to-end spacing violations at the router. The reduced build keeps every unit and every pipeline of the design at one lane each, and the sign-off rules allow reduced sizes past 40,000 cells. The routed netlist is proved equal to the RTL unit by unit: each unit of `mrg_top` (the volatility unit as its four parts) is kept as its own module in synthesis and proved against its RTL at `CFG_PNR`, the top level is proved with the units as boxes, and the routed netlist is proved against the synthesized one register by register. The floorplan gives every register file a halo of 5 um, and the timing repair aims at 40 ps of setup and 10 ps of hold slack (`syn/config.mk`). The commands and settings of each step are in [tools/README.rst](tools/README.rst).

## Release status

Release 1.0 is tagged `v1.0`. Every feature of the first, second and third releases is built and tested on both builds, the sign-off runs above passed, and the whole CI run (`.ci/run`) passed in a fresh clone on the release commit. The third release asks for a proof that reserved exposure always equals the sum over open orders. That property is proved only to a bound of 26 cycles from reset, and an induction did not close in two attempts (see the known issues). The release went ahead with that bound stated.

Release 1.1 adds multi-leg orders to release 1.0: two to four legs on one lane, each checked against its own instrument's band and fat-finger limits, one commit for the group with both exposure sides and `n` throttle tokens, per-leg releases by execution reports, a leg timeout and the outcomes of all legs released back to back. Release 1.1 is marked on the commit that brought the CI run's time down (`v1.1` where tags are kept). Two timing runs of `.ci/run` were started on that commit and neither result was kept, so no full CI pass of the release 1.1 commit is on record. The multi-leg RTL and tests passed it before (`7c5d4a2`), and release 1.2, which contains them, passed it on `368bd42`. The multi-leg figures of synthesis, layout, equivalence, gate level, coverage, formal and mutants were measured on the multi-leg RTL, which that commit does not change. The table above now gives them for release 1.2, with the multi-leg cell count and slack of `make synth` and the thirteen multi-leg tests at gate level kept from release 1.1. The ordering and exposure jobs check groups only as bounded checks, and mutant m49 was open at that release. It has since been proved equivalent. In releases 1.1 to 1.4 the order lane took the `tlast` of a four-beat message sent right behind a unit of `k` outcomes and held it, so such a message left `20 + 4(k - 1)` cycles after its `tlast` transfer at the port, up to 32 behind a four-leg group, while every other well-formed message left after 20. The lane now holds back the fourth beat instead, and every four-beat message leaves 20 cycles after its `tlast` transfer (see the pass latency row above).

Release 1.2 adds positions across venues to release 1.1: the security of every instrument, a maximum long and a maximum short per security checked for every order, replace and leg in the one commit against the open buy, open sell and position summed over every venue and account, the reasons `POSITION_LONG` and `POSITION_SHORT`, outside fills, the staged share read, and the unit `mrg_pos`. The pass latency is that of release 1.1. The whole CI run passed on commit `368bd42`, and the release is marked on the commit that records its results, which changes documents only (`v1.2` where tags are kept). The synthesis, layout, equivalence and gate-level figures were measured on commit `816fdd1`, which has the release's RTL, with `make pnr` run as one command. Three items of its closure were not met at the release: the CI run misses its time on 8 cores after two attempts and passes the two-hour limit on 2 cores, mutant m75 was open, and the share property is checked formally only to 18 cycles in CI and 19 at sign-off, short of the first released share write. The CI time and the share property are still among the known issues, and m75 has since been proved equivalent.

Release 1.3 adds limit-up and limit-down bands tied to auction state to release 1.2: the status message on the market-data lanes with every malformed case dropped and counted, the states `NONE`, `CONTINUOUS`, `AUCTION` and `HALTED` and `UNKNOWN` after initialization, the published edges taken as they are, the auction collar computed bit for bit from per-class fractions and re-collared by the sweep after a class commit, the instrument's `PLAN_REQUIRED` flag, the reasons `HALTED`, `LIMIT_UP` and `LIMIT_DOWN` for every new order, replace and leg with `PRICE_BAND` still checked in every state, the auction gap in the volatility state, the new registers and counters, and the unit `mrg_luld`. The pass latency is that of release 1.1. The review of the feature is rows 30 to 34 of [doc/design_review.rst](doc/design_review.rst). The whole CI run passed in a fresh clone on commit `5b69a4d`. The later commits change documents, and declare the plan cover points as cover properties, after which `make coverage` passed again on `23fe02a`. The release is marked on the commit that records these results (`v1.3` where tags are kept). Two items of its closure are not met, and both are in the known issues: the proof of `mrg_vol_var` in `make pnr` gave no answer within its limit, and the whole CI run was timed on 8 cores only, not pinned to two cores.

Release 1.4 adds self-trade prevention across accounts to release 1.3: a group and a previous group per account, the level table of eight slots per instrument in four banks of two with its join and claim rules, references held by every open order, pending replace and leg and removed by the execution reports, the reasons `SELF_TRADE` and `STP_LEVELS` for every new order, replace and leg, legs of one group crossing each other, the staged level read, the new registers and counters, and the unit `mrg_stp`. The pass latency is that of release 1.1. The review of the feature is rows 35 to 38 of [doc/design_review.rst](doc/design_review.rst). The whole CI run passed in a fresh clone on commit `a364afa`, pinned to two cores, in 94.7 minutes. `make synth`, `make gl-test` and `make gl-xstart` passed on its RTL. The release is marked on the commit that records these results (`v1.4` where tags are kept), with two items of its closure not met: the layout of the reduced build missed its target in two attempts, and the proof of `mrg_stp` against its netlist gave no answer. Both were met later on commit `7828739` (see the layout and equivalence rows), which holds the read ports of one array in one RAM wrapper, checks the market-data price beat from its captured fields, and widens the halos and repair margins of the layout.

## Known issues

Each line is a failing check, a missed target, a step not yet run or a weakness found by a test, a review or by reading, with its reason. None of them fails CI.

- The layout of the reduced build meets its target with little room on paths from input ports. Hold repair at the fast corner puts chains of buffers on the inputs, and these cost about three times as much delay at the slow corner, so the latest paths after routing start at a port (`s_axil_wvalid` to `wready_q` of `mrg_cfg` at +54.45 ps on `7828739`). Without the setup margin of 40 ps, commit `1a36acb` missed by 42.14 ps at the slow corner, from `ord_in_tvalid` to `ready_q` of the order lane (`make pnr`). With halos of 8 um, commit `076e203` missed by 82.41 ps from `md_in_tdata` to `bad_q` of the market-data lane, a compare that now reads captured fields, and by 2.35 ps of hold at the fast corner (`make pnr-layout`). With halos of 2 um its global routing failed on congestion in the nets of `mrg_oid` (10,283 tracks of overflow, `make pnr`). `make pnr` was run once on the final settings and RTL, on 8 cores. A run with another core count or another build of the router may place differently and miss, see [tools/README.rst](tools/README.rst).
- The self-trade properties (no two live levels of one group on one instrument cross, and every slot's live count equals the references held by the open entries) are checked formally only as bounded checks at small sizes: `mrg_stp` alone to 20 cycles from reset (`stp.level_bmc`), and `mrg_oid`, the leg table and `mrg_stp` together to 22 cycles with single orders (`stp.bmc`) and with two-leg groups (`stp.groups`). Neither depth reaches a removal written to the level table, which lands at the end of step 24. The warm tasks (`stp.level_warm`, 15 cycles) start `mrg_stp` alone from any level table that equals the wrapper's pool of references and meets the properties, with empty pipelines, and so reach landed removals, removals one and two cycles apart on one slot and a commit meeting a removal. They caught a planted fault that drops the forwarding of removals. That start state rests on assumptions (no tag live twice in one bank, a nonzero group in every live slot) that are argued from the join and claim rules and not proved, and it says nothing about states with work in flight. With groups, CI checks to 20 cycles (`stp.groups_ci`) and `make formal-signoff` to 22. The induction of the level job (`stp.level_prove`, outside `make formal`) ended with a counterexample after 24 minutes, and the lemmas that it needs are not written (see [dv/formal/README.rst](dv/formal/README.rst)).
- Mutants m123 (the write decode of the level snapshot registers in `mrg_cfg`) and m133 (the default bank and slot of a leg that holds no reference in `mrg_stp_ord`) survive their tests and rest on written reasons in `dv/mutants/waivers.tsv`, the two waivers that the rules allow. Their eqy jobs did not finish (m123 proved 3,125 of 6,235 parts before it was stopped, m133 gave no answer in 16 minutes), see [dv/mutants/README.rst](dv/mutants/README.rst).
- The leg record's order word grows by the level of each leg (to 480, 504 and 440 bits in the small, large and reduced builds), one more column of register-file macros in every build (64, 512 and 10 macros for the order half).
- The equivalence proof of `mrg_vol_var` gave no answer twice on the routed reduced build of commit `597c6fb` (3,591 s and 2,520 s), where it had taken 145 s on `816fdd1`. Since the unit takes only the state fields that it reads, it was proved in 128 s to 141 s in four syntheses, and in 65 s on `7828739`. Synthesis built different arithmetic gates from the same RTL in each of three runs compared (see [tools/README.rst](tools/README.rst)), and whether those gates or the carried fields stalled the earlier proof is not known.
- The band proof starts at the plan table's write port. The status decode, the status table and the collar arithmetic of `mrg_luld` are checked in simulation only (`tb_mrg_luld` against a 64-bit reference, and every top-level outcome against the model), not formally. The proof of mutant m110 holds both designs with two instruments, takes the status table's read word in a cycle without a read as one unknown shared by both designs, and does not prove that the table size is irrelevant (see [dv/mutants/README.rst](dv/mutants/README.rst)).
- In the large build each lane's `mrg_collar` has its own copy of the plan cover properties, and the coverage report counts every copy. Whether lanes 1 to 3 reach every plan state is decided by the traffic of the tests, not required by them.
- The product `P * f` in `mrg_luld` is now formed as four partial products in `U + 2` and summed in `U + 3`. `make synth-luld` (the unit alone at the large build's size) gave +135.5 ps by the estimate of the layout, with the worst path now in the fraction stage `U + 1`, and -19.1 ps with ideal clocks at the worst product endpoint, against -100.7 ps before the change (that figure is no margin, because synthesis trades spare slack for area). The full `make synth` of the self-trade RTL met the clock by +49.0 ps by the estimate, with no `mrg_luld` endpoint among its 1,000 worst endpoints with ideal clocks, the last of which is at +95.9 ps.
- Reserved exposure equal to the sum over open orders is checked by SymbiYosys only as a bounded model check at small sizes, of 24 cycles from reset in `make formal` and 26 in `make formal-signoff`, with its supporting invariants checked in every cycle to a depth of 12 (`make formal`). k-induction did not close in two attempts. The second states a lemma that ties every lookup in flight in `mrg_oid_pipe` and `mrg_oid_commit` to the table (`make formal-oid.prove`), but its own induction step was not decided in 15 minutes, and the invariants that the `mrg_expo` and `mrg_exec_amt` pipelines need are not written. A bounded check that drives one order through new, acknowledged, partial fill, replace, replaced, cancel and cancelled with a second order on the account (`make formal-expo.lifecycle`) did not finish in 20 minutes and runs outside `make formal`. Only its cover, which reaches the whole lifecycle in cycle 29, is part of `make formal`. The same invariants run as concurrent SVA in every top-level test (see [dv/formal/README.rst](dv/formal/README.rst)).
- The share property (per security and side, reserved less released shares equal to the share reservations of the open entries) is checked formally only as a bounded check at small sizes with every `ENABLE` clear: in every cycle to 18 cycles from reset in `make formal` and to 19 in `make formal-signoff`. Neither depth reaches the first released share write, which lands at the end of cycle 24. A run to 26 cycles (`make formal-share.deep`) gave no answer with two engines in two attempts (36 and 16 minutes), and the group tasks (`make formal-share.groups`) were not decided. Released share totals are therefore checked by the share assertions in every top-level test and by `tb_mrg_pos`, not formally. Outside fills, positions and the share read are not in the formal job.
- `make formal` runs four bounded checks at a lower depth than at sign-off to shorten CI: the exposure sum to 24 cycles instead of 26, with groups to 18 instead of 24, the share sum to 18 instead of 19, and the self-trade references with groups to 20 instead of 22. Runs that need the last cycles (an order issued in cycle 13 or 14 or a report merged in cycle 6 or 7 for the exposure sum, any group report at a quiescent cycle) are checked only by `make formal-signoff`, which is not part of CI. `make -j3 formal-signoff` passed on commit `9326df4` (`formal-signoff: 3 passed, 0 failed`) in 13.6 minutes on six cores shared with other work. `make formal-signoff` has not been run since `stp.groups` joined it.
- A share position cannot reach its saturation at 2^63 - 1 from the top-level ports in a test of practical length (about 2^31 outside fills at the largest quantity). It is reached only in `tb_mrg_pos`, and the account's currency position saturation by outside fills is reached at the top level (`pos_saturation`).
- In the top-level tests the design answered `SEC_READ` at `W = T + 5`, `T + 6` or `T + 7` (461, 3 and 7 reads in the CI run of commit `368bd42`), so the upper end of the bound `T + 5 <= W <= T + 10` is met only in `tb_mrg_cfg`, which checks a response at every delay from five to ten cycles.
- The serializer order is proved unbounded with two lanes. A four-lane induction at depth 24 ran out of its 15-minute limit in its base case (step 15 of 24), so four lanes are reached by a cover task only.
- Multi-leg groups are checked formally only to a bound, with two-leg groups at the jobs' small sizes. The ordering properties hold with groups to 29 cycles from reset (`make formal-dec.groups`), which reaches the second-leg push of the earliest groups only, and the group induction (`make formal-dec.group_prove`) was not decided: at depth 8 its base case passed and its induction step was stopped after 22 minutes, and it still needs a lemma on the serializer queue. The exposure sum holds with groups to 24 cycles from reset (`make formal-expo.groups`, part of `make formal-signoff`, with 18 cycles in `make formal`) and its invariants in every cycle to 18 (`make formal-expo.groups_invariants`). At 24 cycles no quiescent cycle follows a report that releases from a group with nonzero amounts, so the released totals that such reports write are checked in simulation only. The 26-cycle check with groups gave no answer in 34 minutes. The covers of both jobs reach accepted and rejected groups, a fill of one leg and a cancel of a group with a leg partly filled.
- The CI run misses its time target on 8 cores in two attempts. The first attempt ordered the goals, moved the test tasks out of line and compiled the coverage models' cold code at `-O0`. The second ran three bounded formal checks at a lower depth in CI with their full depths in `make formal-signoff`, gave one coverage model behavioural RAMs, compiled the simulator's run-time library once for all coverage models and the unit models at `-O1`. The best figure is 36.9 minutes on 8 cores against the aim of half an hour, with 284 CPU-minutes in all, on commit `5b69a4d` with nothing else on the machine, after 41.8 minutes with 306 CPU-minutes on `98340d1` and 42.5 minutes with 320 CPU-minutes on `368bd42`. The critical path on 8 cores is the two top-level coverage models, which took 1,359 s and 1,396 s to build on `5b69a4d`, and then the top-level runs on them. On two cores (`taskset -c 0,1`) with nothing else on the machine, the run of `96c35e3`, which marks release 1.3, passed in 95.7 minutes with 190 CPU-minutes, within the 100 minutes asked of two cores but with less than five minutes to spare, so every check that a later feature adds to CI must come with a cut elsewhere. The mutants ended 38 minutes in and the coverage report 72 minutes in, and the large-build tests ran last. The CPU time of an 8-core run does not bound a two-core run, whose jobs contend less for memory and caches. The mutant proofs and the double run of every test, once in the simulator and once in its coverage model, are the parts left to cut. With self-trade prevention the run grew to 45.8 minutes and 354 CPU-minutes on 8 cores (`163ae71`). CI was then cut: coverage runs only the large build's top-level tests and three unit tests (four models instead of 24), every test of the simulator runs on one thread, a proved mutant row runs only the first seed of its test, and the self-trade group task runs to 20 cycles in CI. The two-core run of `a364afa` then passed in 94.7 minutes (187 CPU-minutes), within the 100 minutes but again with about five minutes to spare, so the next feature must come with a further cut. The 8-core run of that commit was not taken. With the fourth-beat hold and `legs_next_latency` on both builds, the two-core run of `8f78be5` passed in 80.5 minutes (159 CPU-minutes) with nothing else on the machine. Why it took 14 minutes less than the run of `a364afa`, with two more tests, was not analysed, so the margin it shows is not counted on. The two-core run of `ccc9552`, with the RAM wrapper's read ports, the price check off the port and the layout settings, passed but took 147.6 minutes (291 CPU-minutes), which misses the 100 minutes asked of two cores. The mutants ended 53 minutes in (37 on `8f78be5`), the coverage report 62 minutes in (38) and the formal tasks 92, and most top-level tests ran after them, to 145. Its CPU time is nearly twice that of `8f78be5`, yet `top_stp_random_1` and `tb_mrg_pos`, run together on one core, took 41 CPU-seconds on `ccc9552` against 47 on `076e203`, so the new RTL did not make these simulations slower. The cause was not traced, and the two-core run was taken once.
- Three line and branch points of `rtl/` are never reached: the default arm of the report-outcome case in `mrg_cfg`, the saturation of a queued message's age in `mrg_dec`, and the overflow arm of the market-data merge in `mrg_vol_merge`.
- `make coverage` measures the large build's top-level tests less its throughput runs, and three unit tests. On the self-trade RTL these runs reached every point that all tests reached, but a line that only a left-out run reaches after a later change shows up as missed until its test is added to `COVERAGE_TESTS` (see [doc/verification.rst](doc/verification.rst)).
- The proof of mutant m13 rests on the merge's own outputs. That `mrg_oid` takes a merged report only together with its valid flag is read from the RTL, not proved. The proofs of m08, m23, m38, m46 and m49 likewise assume what their neighbours do, read from the RTL and not proved: for m08 and m38 that the leg, open-order, throttle and exposure units and the counters act on an issue record only with its valid flag, for m23 that `mrg_vol` takes the class only in the cycle after a class read, for m46 that `mrg_oid` reads the free-list head only at a group commit, and for m49 that no new order or replace reaches `mrg_oid` with a zero quantity, which `mrg_ord_rx` does not assert (see [dv/mutants/README.rst](dv/mutants/README.rst)).
- The proof of mutant m75 holds the small build's report path with one lane, so the large build's four-lane receiver and merge are not part of it. The proof of m49 took 489 s of its 1,500 s limit on one quiet core, so on a busy machine it may run out of time, which fails `make mutants`.
- The first draw's rows m17 to m20 left the table before any run, and the files that draw read were never committed, so the lines of m18 and m19 were taken from their line numbers when they came back as m99 and m100. The other line that m19 may have meant, the default arm of the report-type case in `mrg_oid_pkg.sv`, survives `tb_mrg_oid` when mutated the same way. It looks unreachable at the top level, because the report receiver refuses unknown report types, but it is not in the mutant table and has no proof.
- `make synth` on the full large build meets the clock by the synthesis estimate (+41.0 ps on `7828739`), not after layout. The small and large builds cannot be laid out with this router, because the 128x64 register file leaves M4 end-to-end spacing violations, so the layout runs on the reduced build.
- A proof of the whole reduced build against its RTL did not finish within its one-hour limit, so the routed netlist is proved unit by unit, with `mrg_vol` as its four parts. On the multi-leg RTL the proof of `mrg_exec` took 1,276 to 2,473 s of its one-hour limit (1 to 27 s on release 1.0), and on the positions RTL the proof of `mrg_pos` took 1,786 s under a load average of 13 to 70, so on a busier machine either may time out, which fails `make pnr`. The proof of `mrg_pos` took 320 s in a run of `make pnr` on a machine with little other load. On `7828739` every unit proof took 65 s or less in `make pnr`. The proof of the top level turns off the check for glitches on the internal reset, which comes straight from the last flop of the reset synchronizer.
- At gate level only the small build's netlist is simulated, with `smoke` in `make gl-test` and the multi-leg tests run by hand with `GL_TEST`. The share tests have not been run at gate level, and the large build's netlist is not simulated.
- The random multi-leg tests never put a runt or a wrong `tkeep` inside a group. Runts and short messages are sent right after groups (`legs_pacing`) and in broken sequences, but not as a middle leg.
- A runt's `tlast` that the lane holds counts its pass latency of 20 cycles from the end of the hold, which the specification defines as its arrival cycle, because a runt cannot be known before its `tlast` is taken. Counted from the beat's transfer at the port, such a reject leaves 21 to `19 + 4k` cycles later, where `k` is the outcomes of the lane's previous unit: 21 to 23 after a single message (`malformed`) and up to 35 after a four-leg group (`legs_pacing`). The same holds for the `tlast` of a message longer than four beats that was part way in when a leg timeout expired. Four-beat messages are never held.
- No top-level test sends a message longer than four beats that is part way in when a leg timeout expires, so the hold of its `tlast` that the specification states is followed by the testbench's prediction of `ord_in_tready` but never exercised, and its latency of 21 to `19 + 4k` cycles from the transfer is not measured. The directed timeout tests send the next message's first beat after the expiry. A count of such held beats, added to a copy of the testbench, found none in the tests `random` (seeds 1 to 5 and the large build), `legs_random` (seeds 1 and 2 and the large build), `luld_random`, `pos_random` and `stp_random` (seed 1 each), `malformed`, `legs_pacing` and `backpressure`. A four-beat message part way in at an expiry, which waits before its fourth beat, is reached by `legs_random` and `legs_timeout_backpressure`.
- The open-order table needs 379 to 386 bits per slot, about 117 Mbit of register-file macros in the large build against the architecture's estimate of about 80 Mbit.
- The report stream of `mrg_expo` still keeps two copies of its released totals, one per reader, in the pattern that stalled the proof of `mrg_stp` until its copies became read ports of one array. Its proof passes (45 s on `7828739`).
- `tb_mrg_ram_check` counts at most one check and one collision a cycle whatever the number of read ports, so the counts that the library test prints for the five-port RAM are not per port.
- With every register started from random values, outputs can be high at the first clock edge while `rst_n` is low, because no reset edge reaches a register whose reset net starts low. The testbench skips its reset check on that first edge only.
