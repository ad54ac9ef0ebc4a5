# Gallarate-L1D

Gallarate-L1D is the private L1 data cache of one RISC-V core: write-back,
write-allocate, virtually indexed and physically tagged, and kept coherent by a
directory MOESI fabric of our own design. It is written in SystemVerilog and
targets ASAP7 at 384 MHz (2.604 ns).

| build | capacity | ways | load pipes | MSHRs | store buffer | fill / victim buffer lines |
|---|---|---|---|---|---|---|
| `gl_l1d_large` | 64 KiB | 16 | 2 | 16 | 16 | 6 / 4 |
| `gl_l1d_small` | 32 KiB | 8 | 1 | 8 | 8 | 2 / 2 |

Both builds have 64 sets of 64-byte lines, eight 8-byte data banks, a 56-bit
physical address and one clock and reset. The configuration is the struct
`gl_cfg_t` in `rtl/gl_pkg.sv`, with the two values `GlCfgLarge` and
`GlCfgSmall`.

## Block diagram

```
            load req/PA/rsp (per pipe)   kill   store   atomic   registers   notices
                      |                   |       |        |         |           ^
        +-------------v-------------+     |   +---v--------v---------v---+       |
        | gl_ld_pipe x NumLdPipes   |<----+   | gl_st_buf    gl_amo      |       |
        | S1 micro-tag, S2 compare, |<----|---| entries,     LR/SC, AMO, |       |
        | S3 replay, response buf   |     |   | forwarding,  CBOs, flush |       |
        |                           |     |   | store RMW    registers   |       |
        |                           |     |   +--------------------------+       |
        +--+--------+----------+----+     |                                      |
           |        |          | miss,    | kill                                 |
           |        |          | answers  |                                      |
   +-------v--+ +---v-------+ +v----------v------+    install, views  +----------+---+
   |gl_tag_arr| |gl_data_arr| | gl_mshr          |<------------------>| gl_coh       |
   |tag copies| |8 banks,   | | MSHRs, pending   |                    | state pipe   |
   |state,    | |arbiters   | | queue, fill buf  |                    | T0-T2, victim|
   |utag, LRU | +-----^-----+ +--------+---------+                    | and snoop    |
   +----^-----+       |                | REQ, CompAck, CompData, Comp | data buffers |
        | shadow read,| line port      |                              +---+----------+
        | row writes  |                |                              |   | snoops, SnpResp,
        +-------------+----------------|------------------------------+   | Evict/WB, DAT out
                                       |                                  |
                               +-------v----------------------------------v--+
                               | gl_fab: six credit links, link handshake    |
                               +-----+------+------+------+------+------+----+
                                    REQ    SNP   RSPo   RSPi   DATo   DATi    link req/ack
```

## Design

- Every channel, inside and at the ports, is a valid/stop channel as in
  "Synchronous Elastic Systems" (Kishinevsky and Cortadella), section "Basics
  of elastic systems". The load request and PA ports, the register and
  notice channels and DAT out pass through two-entry elastic buffers, and the
  inbound fabric links have receive buffers sized from their credit loops.
- A load takes three cycles from request to response when the micro-tag way
  predictor is right and four when it is wrong. The core's squash of a load is a
  kill (an anti-token). The load pipes act on it in its own cycle, in every
  stage and in the response buffer, and a covered response drops its valid at
  once. The MSHRs register the kill and mark the covered targets dead in the
  next cycle, holding back their answers in that cycle. A load pipe hands its
  miss over whatever the kill of that cycle, so a load killed in the cycle of
  its miss may still send a read (chapter "Microarchitecture", section "Kill
  in the MSHRs").
- Misses go to 16 (8) MSHRs of up to eight targets, with a pending-miss queue
  beside them. The critical beat is answered first.
- Committed stores coalesce in 16 (8) one-line entries of `gl_st_buf`, which
  forwards their bytes to loads. An entry asks the state pipe for write
  permission, which grants a line in E or M and locks it, or sends an Upgrade
  or ReadUnique through the MSHRs. The install of that miss then grants the
  entry in the same state pipe pass, so a snoop cannot take the line between
  the install and the write. The granted entry is merged into the line
  by a read-modify-write through a line-wide store port of the data banks.
- A granted store or atomic locks its line until its bank write has landed.
  The locked accesses rank first at every data bank, so a lock lasts at most
  6 cycles from its grant, for a store and for an atomic. Every other
  requester at a bank is raised after three refusals in a row, so none of
  them waits without bound (chapter "State pipe", section "Line locks").
- The state pipe in `gl_coh` is the only writer of tags and line state. It
  takes snoops, installs, upgrades, store permission and the atomic unit's
  grants, CBOs and flush steps, keeps victim and snoop
  data buffers, and orders eviction notices after the load responses that read
  the old line.
- `gl_amo` performs one atomic at a time after the store buffer has drained.
  LR, SC and the AMOs get their line in E or M from the state pipe, or through
  an MSHR, and run a locked read-modify-write with the 64-bit add and compare
  in a stage of their own. LR holds its line for the programmable window. CBO
  clean pins its way under a WriteClean, CBO flush and inval write dirty data
  back, and flush-all stops the core's channels, waits for the cache to drain
  and walks every way through the state pipe.
- The register file (`gl_amo_regs`) holds the ID, control, flush, status and
  sticky error registers of the interface chapter.
- The MSHRs check the state that every CompData grants. A grant that does
  not fit its read is taken, flagged in `ERR_STATUS.PROTOCOL`, and installed
  as a state the home can hold for this cache (chapter "Fabric protocol",
  section "Grant checks"). Other flits that the protocol makes errors (a
  CompData for an upgrade that waits for Comp, a WbGo or WbStale that its
  victim buffer entry does not expect, a snoop that meets owed data) are
  dropped with the same flag.
- A CompAck for a CompData leaves as soon as both beats are in, unless the
  fill has a store or atomic target, in which case it waits for the install.
  An MSHR whose txn still has such a CompAck waiting is not allocated, so no
  later CompAck on the txn queues behind an install.
- A snoop that owes data and finds no free snoop data buffer line is answered
  at once, and its data waits in its way or fill buffer line. Every snoop id
  has an owed data slot of its own, so a snoop needs only an RSP slot to be
  admitted, however many lines owe data behind a stopped DAT out. Owed lines
  are read out oldest first, ahead of new snoops, within a stated bound once
  DAT out accepts (chapter "State pipe", section "Owed data").
- The fabric port reports every DAT in beat with the error flag in the cycle
  after it accepts it. The MSHRs mark that read failing at once, drop its
  store targets and give it no new target, so a store that transfers 3 or
  more cycles after the last beat of a failed CompData is not dropped by it,
  whatever the fill buffer and the DAT in queue are doing (chapter
  "Microarchitecture", section "Fill errors in the MSHRs").
- `gl_fab` holds the six links (REQ, SNP, RSP in and out, DAT in and out) with
  credit counters and the link handshake that brackets a reset of the cache.

The specification is in `doc/`: `interface.rst` (ports, registers, where
requests meet, reset), `protocol.rst` (fabric protocol), `state_pipe.rst`,
`microarchitecture.rst` (channels between units) and `design_review.rst`. The
register header for software is `sw/gl_l1d_regs.h`.

## Build and test

The test command is

```
make ci
```

which runs six targets in turn and goes on after a failure:

- `lint`: Verilator `-Wall` and slang on each build, as simulated and as
  synthesized.
- `test`: every unit and top-level test (`dv/run_tests.sh`), in parallel with
  one job per core, with coverage counters in every image.
- `elab`: Yosys with the slang frontend, failing on any latch, combinational
  loop, undriven or multiply driven net.
- `coverage`: the merged line, branch and cover point figures of the tests
  that `test` ran (below).
- `formal`: the SymbiYosys proofs.
- `mutants`: all 30 rows of the mutant table (below).

`.ci/run` checks the tools, installs what Debian provides (ccache among
them), calls `make ci`, and then checks that each target ended cleanly and
printed its closing figures: a clean lint and elaboration of both builds, the
count of passed tests with none failed, the line, branch and cover point
figures with a pass, a passed line for every proof in `formal/`, and every
mutant row killed, proved equivalent or waived, with at most two waived. A
missing figure fails the run. Outside CI, `make
model` runs the Murphi models with rumur, `make synth` and `make synth-units` the
synthesis, `make pnr` the layout of single units, and `make netlist-test`
and `make netlist-reset` the simulations of either build's netlist
(below). These need `FLOW_HOME`.

In the last `.ci/run`, on a clean clone of revision 89aceb7 with an empty
HOME (8 cores, beside a layout on four threads), lint took 36 s, test
1,005 s with its image builds, elab 18 s, coverage 11 s, formal 54 s and
mutants 1,000 s, and `make ci` 2,124 s, about 35 minutes in all. That is
above the half hour that CI aims at. The run before it, on 54a8475 beside a
layout and a top-level test run, took 1,429 s with 23 fewer tests. Before
the start-up code of the top-level images was compiled without
optimization, one image build alone took over 15 minutes.

Tools: Verilator 5.052, slang 11, Yosys with `read_slang`, GNU make, gcc,
rumur for `make model` and Icarus Verilog 13 for `make netlist-reset`.

## Measured results

Each figure is printed by the named test of `make test` (fixed seeds, both
builds). The targets are the requirements' figures, or the bound of the
chapter named beside them. We took every figure with `make test
COVERAGE=0 TESTS='^top_'` on revision c26f422, which holds the delivered RTL
of 2488bf1 and the present tests (245 tests passed).

| use case | figure | large | small | target (large / small) | test |
|---|---|---|---|---|---|
| 1, streaming misses, 40-cycle fill | fills per cycle | 0.369 | 0.186 | 0.36 / 0.18 | `top_*_stream` |
| 1 | marked-graph bound | 16/43 = 0.372 | 8/43 = 0.186 | | `top_*_stream` |
| 2, hits at full width | loads per cycle | 1.821 | 0.999 | 1.7 / 0.95 | `top_*_hits` |
| 3, a missing snoop every 4 cycles | loads per cycle | 1.804 (1.810 alone) | 0.999 (0.999 alone) | within 5% | `top_*_hits_snoops` |
| 3, snoop answer with REQ and DAT held | longest, cycles | 14 | 11 | 32 | `top_*_snoop_bound` |
| 3, the same with dirty snoops | longest, cycles | 19 | 22 | 32 | `top_*_dirty_snoop_bound` |
| 3, 16 lines in M snooped every 4 cycles, up to 13 of them owing data, REQ and DAT out held, notices stopped | longest, cycles | 5 | 5 | 32 | `top_*_owed_lines_snoop_bound` |
| 3, any snoop in any top-level test | longest, cycles | 23 | 22 | 32 | `top_large_same_set_stores`, and `top_small_dirty_snoop_bound`, `top_small_owed_data_bound` and `top_small_same_set_stores` |
| owed snoop data, peers reading 96 dirty lines one a cycle with DAT out open | longest wait, cycles | 13 | 13 | 1,567 / 1,237 (state pipe chapter, section "Owed data") | `top_*_owed_data_bound` |
| a locked store, AMO and LR window with both pipes hitting its bank, REQ and DAT held | longest snoop wait for the lock / answer behind the window, cycles | 4 and 4 / 18 | 4 and 4 / 18 | 6 and 6 / 25 (state pipe chapter, section "Line locks") | `top_*_lock_bank_saturation` |
| a store, AMO, LR or SC under peer ReadUniques every few cycles | ReadUnique or Upgrade sent per operation, at most | 1 | 1 | 1 (state pipe chapter, section "Install grant") | `top_*_progress_contend`, `top_*_lr_sc_contend` |
| LRs back to back on one line with snoops to it | longest snoop answer, cycles | 14 | 14 | 32 | `top_*_lr_chain_snoops` |
| 2, predicted hit without a bank conflict | latency, cycles | 3 | 3 | 3 | `top_*_first_hit_predicted` |
| 2, mispredicted hit (`CONTROL.WP_EN` 0) without a bank conflict | latency, cycles | 4 | 4 | 4 | `top_*_hit_latency_wp_off` |
| 2, mispredicted hit (`CONTROL.WP_EN` 1, a virtual page that hashes like another way of the set) without a bank conflict | latency, cycles | 4 | 4 | 4 | `top_*_mispredicted_hit` |

Load-to-use latency over every load of `top_*_hits` (bank conflicts,
mispredicts and tag-write stalls included):

| cycles | 3 | 4 | 5 | 15 |
|---|---|---|---|---|
| large, loads | 3525 | 459 | 13 | 3 |
| small, loads | 3995 | 2 | 2 | 1 |

The 4-cycle loads of the large build are mostly bank-conflict losers. The
first hit on a newly filled line is predicted, because the install writes the
micro-tag of the load that missed (`top_*_first_hit_predicted` uses a TLB whose
virtual page bits differ from the physical ones).

## Synthesis and layout

`make synth` takes each build through the OpenROAD flow's synthesis for ASAP7
(Yosys with the slang frontend, ABC with the flow's speed script) and times
the netlist with OpenSTA at the slow corner WC, with a 2.604 ns clock and no
wire load (`syn/report.tcl`). The data banks and the tag copies are fakeram
macros. The build tops are synthesized with their module hierarchy kept
(`SYNTH_HIERARCHICAL` in `syn/config.mk`), so ABC maps each module on its
own. Flat, the large build reached ABC as one netlist of 327,809 gates, and we
stopped that mapping after five minutes to run the hierarchical one.

`make synth-units` synthesizes every unit alone in both builds'
configurations, with the same config.mk and SDC. The SDC gives every port a
maximum and a minimum delay, measured from the clock at a reference register
of the unit:

| ports | input max | input min | output max | output min |
|---|---|---|---|---|
| core and fabric ports, `rst_ni` | 30% of the cycle (781 ps) | 34 ps | 30% of the cycle | -10 ps |
| `ld_kill_valid_i`, `ld_kill_i` and `ld_rsp_valid_o` | a third of the cycle (868 ps) | 34 ps | a third of the cycle | -10 ps |

- The kill lowers `ld_rsp_valid_o` in its own cycle, so that path crosses
  the core, the cache and the core again, and each gets a third of the
  cycle.
- In the block, the flop on the far side of a port hangs from the same clock
  tree as the unit's own registers, so the port delays start at the clock
  pin of a register of the unit. Before clock tree synthesis every register
  sees the ideal edge, so the first clock pin by name is taken and synthesis
  timing does not depend on the choice.
- Once the tree is built, `syn/post_cts.tcl` measures every port delay again
  from the register that the tree reaches first at BC, and the global route
  step repairs the hold paths that this uncovers. The layout report finds
  the earliest register again on the extracted parasitics, and it times the
  ports from that register if the reference is more than 1 ps later.
- The minimum input delay is the clock-to-output delay of a flop at the fast
  corner, and the minimum output delay covers the hold time of the receiving
  flop.
- The only exception is a false path from `rst_ni` until placement has
  buffered it. `syn/pre_cts.tcl` lifts it before clock tree synthesis, so
  the flow repairs and times its recovery and removal from then on.
- A unit's ports get the same budgets as the block's, so a path that enters
  and leaves a unit through logic is held to 40% of the cycle there.

The block is signed off unit by unit, so these port checks stand in for
hold between units. Take a path from unit S to unit R, and assume that the
block's tree brings the clock to both units' clock ports at the same time.
S's output check keeps the data at the port until 10 ps after S's earliest
register clock, and R's input check lets it change no earlier than 34 ps
after R's earliest register clock. The real hold slack of the path is
therefore at least

    R's input hold slack + (S's earliest register clock - R's) - 24 ps

with all three figures at BC, from the layout table. The term in brackets is
negative where R's tree reaches its first register later than S's, and R's
input hold slack must then cover it.

### Both builds

On revision 2488bf1, whose RTL is the delivered one, on the shared 8-core
machine beside top-level image builds and simulations (load 10 to 25), with
`make synth-gl_l1d_large SYNTH_CORES=3` and `make synth-gl_l1d_small` run
side by side. Times are wall clock.

| build | cells | flops | macros | area (um2) | of which macros | worst setup slack WC (ps) | kill to `ld_rsp_valid_o` slack (ps) | time (s) |
|---|---|---|---|---|---|---|---|---|
| `gl_l1d_large` | 470,013 | 49,409 | 41 | 93,629 | 35,672 | +160.1 | +485.1 | 1,598 |
| `gl_l1d_small` | 211,434 | 27,823 | 20 | 44,592 | 17,077 | +421.8 | +421.8 | 412 |

- Both builds meet 2.604 ns at WC with no failing endpoint. The large
  build's worst path runs between registers, from a load pipe's S2 register
  (`fwd_wpa_o`) into the answer targets of the MSHRs' fill stage (2,328 ps
  of logic, 51 levels). The same register reaches the MSHR entries' line and
  op fields with +172.1 to +188.2 ps. The small build's worst path is the
  kill to `ld_rsp_valid_o`, and its worst path between registers (from the
  same S2 register into an MSHR entry) has +524.7 ps.
- The kill does not reach the MSHRs' target registers in its own cycle.
  The load pipe hands its miss over whatever the kill, and the MSHRs apply
  the kill one cycle late from a register and hold back the answers it
  covers (chapter "Microarchitecture", section "Kill in the MSHRs"). The
  worst path from the kill into a register ends in a load pipe's response
  buffer, +982.9 ps in the large build.

### Units

Each unit alone, from `make -j2 synth-units` on revision 2488bf1 (the
delivered RTL), beside the state it must hold. The run shared the machine
with the netlist simulations below and top-level image builds.

| unit | build | cells | flops | state it must hold (bits) | macros | area (um2) | worst setup slack WC (ps) | time (s) |
|---|---|---|---|---|---|---|---|---|
| `gl_ld_pipe` | large | 7,722 | 632 | 581 | 0 | 974 | +316.7 | 58 |
| `gl_ld_pipe` | small | 6,802 | 631 | 581 | 0 | 841 | +467.3 | 57 |
| `gl_st_buf` | large | 106,468 | 10,948 | 10,528 | 0 | 12,737 | +201.1 | 723 |
| `gl_st_buf` | small | 42,705 | 5,507 | 5,136 | 0 | 5,432 | +366.6 | 127 |
| `gl_tag_arr` | large | 146,557 | 15,363 | 13,248 + 2,112 | 9 | 31,375 | +556.6 | 420 |
| `gl_tag_arr` | small | 53,038 | 7,298 | 6,592 + 704 | 4 | 12,901 | +605.2 | 114 |
| `gl_data_arr` | large | 12,790 | 595 | 0 + 512 | 32 | 23,330 | +533.4 | 38 |
| `gl_data_arr` | small | 7,950 | 544 | 0 + 512 | 16 | 11,868 | +631.1 | 26 |
| `gl_mshr` | large | 109,711 | 9,805 | 8,924 | 0 | 13,509 | -31.9 | 1,079 |
| `gl_mshr` | small | 41,377 | 4,100 | 3,728 | 0 | 5,199 | +272.6 | 202 |
| `gl_coh` | large | 59,227 | 7,330 | 4,920 | 0 | 7,490 | +105.2 | 165 |
| `gl_coh` | small | 37,059 | 5,646 | 3,444 | 0 | 5,009 | +247.1 | 72 |
| `gl_fab` | large | 16,155 | 3,260 | 2,760 | 0 | 2,340 | +1109.0 | 50 |
| `gl_fab` | small | 16,155 | 3,260 | 2,760 | 0 | 2,340 | +1109.0 | 26 |
| `gl_amo` | large | 4,403 | 624 | 547 | 0 | 599 | +1163.6 | 42 |
| `gl_amo` | small | 4,366 | 622 | 547 | 0 | 595 | +1203.8 | 22 |

- The state is the payload the specification gives each unit: store buffer
  entries of 512 data, 64 mask and 50 line bits with their order matrices,
  line state, owing bit, micro-tag and PLRU of every set and way, MSHR and
  queue entries of 226 bits with fill buffer lines of 734, victim and snoop
  data lines, and the fabric's receive buffers. The tag array also holds the
  last row read from each tag copy (704 bits large, 352 small), because the
  RAM wrapper keeps its output after a write or an idle cycle.
- The state column does not count the owed-data slot that `gl_coh` keeps
  for every snoop id, so its flops are 64% (small) and 49% (large) above it.
- Every other unit's flops are within 35% of that state. The rest are control,
  the state pipe's admission slots and bank queue, and the fabric's transmit
  registers. `gl_fab` and `gl_amo` are configured alike in both builds.
- The tag array was the outlier in logic. Its state, owing and micro-tag
  writes indexed the whole array with a variable set and way, which Yosys
  built as a mux of the whole array per writer and way (about 274,000 mux
  bits in the coarse netlist). The writes are decoded to one enable per set
  and way, and no mux of the whole array is left.
- `gl_mshr` alone in the large build did not finish within the unit time-out
  of an hour until its merges wrote each target slot through a mux of its
  own, from one decode of each requester's entry and slot, instead of a mux
  of the whole 226-bit entry per requester.
- The load pipe's tag compare, forwarding merge and response buffer are
  about 7,000 cells per pipe. The store buffer's forwarding reads a 64-bit
  word of every entry for each pipe, and most of the tag array's logic is the
  read ports of its flop arrays (two micro-tag rows, five state rows) and the
  enable of every flop, because ASAP7 has no flop with an enable.
- `gl_mshr` alone in the large build misses its budget by 31.9 ps on the
  path from `miss_req_i` to `perm_res_o` through the allocation, where the
  store buffer's permission miss is decided after the loads of the same
  cycle and MSHRs whose txn has a CompAck held for its install are passed
  over. It has 1,073.5 ps of logic between two unit ports, against the
  1,041.6 ps (40% of the cycle) that a unit's port budgets leave such a
  path. In the block the path runs from a load pipe's S2 register through
  the MSHRs into the state pipe's T2 result, and no path of the large build
  has less than +160.1 ps. The unit's worst path between registers has
  +900.3 ps.
- `gl_coh` alone in the large build has +105.2 ps on a path from
  `lock_line_i` to `sh_rd_set_o`, 936 ps of logic between two unit ports.
  In the block that path starts at the store buffer's lock registers and is
  not among the worst.

### Layout

`make pnr` lays out units one at a time with the stock flow, each with its own
macros, from the same config.mk and SDC, because both builds are past 40,000
cells. `scripts/pnr_check.py` reads each unit's report (`syn/pnr_report.tcl`)
and fails when a figure is missing, a line is not understood, a net is
unrouted, the router left a DRC violation, no reset pin was timed, the port
delays are not measured from the earliest register at BC (within 1 ps), or
setup, hold, recovery or removal slack is negative at WC or BC. The
registers include the macros, whose clock pins are timing sinks like any
flop's. `PNR_UNITS` names the units to run. By default these are every unit
of the small build and `gl_ld_pipe` and `gl_data_arr` of the large build.

The figures come from `make pnr-unit-<unit>-<build> PNR_CORES=4`, run one
at a time on the shared 8-core machine unless noted. `syn/layout_runs.md`
records every attempt. The delivered RTL is revision 2488bf1, on which
`gl_mshr` was laid out. The other units below were laid out on earlier
revisions. In each of them the unit's own
RTL, the SDC, the flow settings and `scripts/pnr_check.py` are those of
2488bf1, and the RTL that changed since lies outside the unit.

| unit | build | revision | cells | die (um) | unrouted nets | router DRC violations | setup WC / BC (ps) | hold WC / BC (ps) | recovery WC / BC (ps) | removal WC / BC (ps) | earliest register clock BC (ps) | time (s) | check |
|---|---|---|---|---|---|---|---|---|---|---|---|---|---|
| `gl_ld_pipe` | small | 2454e7a | 7,328 | 47.9 x 47.9 | 0 | 0 | +350.9 / +630.3 | +47.9 / +35.1 | +1633.1 / +1738.3 | +38.4 / +28.9 | 61.3 | 1,515 | passes |
| `gl_data_arr` | small | 2454e7a | 12,807 | 175.9 x 175.9 | 0 | 0 | +293.8 / +690.2 | +81.5 / +11.8 | +1578.3 / +1707.0 | +66.6 / +30.2 | 115.5 | 1,979 | passes |
| `gl_amo` | small | 499c5ea | 4,744 | 40.6 x 40.6 | 0 | 0 | +616.7 / +848.3 | +52.6 / +38.4 | +1494.9 / +1677.6 | +33.8 / +31.7 | 66.7 | 973 | passes |
| `gl_fab` | small | 1b48a8f | 17,099 | 78.5 x 78.5 | 0 | 0 | +477.8 / +776.6 | +26.9 / +23.7 | +1453.5 / +1648.6 | +21.0 / +21.9 | 91.7 | 1,665 | passes |
| `gl_mshr` | small | 2488bf1 | 40,893 | 116.0 x 116.0 | 0 | 0 | +57.1 / +591.4 | +10.7 / +16.6 | +1354.2 / +1586.1 | +15.2 / +18.9 | 125.5 | 7,170 | passes |

`gl_amo` ran with two cores, beside the `gl_st_buf` layout and both builds'
synthesis, and `gl_fab` with three, beside a CI run. The out-of-memory
killer ended the first detailed routing of `gl_mshr` at 14.0 GB beside a CI
run, and its time adds the resumed run from global routing (3,358 s and
3,812 s).

The worst hold slack from a data input at BC, on which the margin between
units is built (section "Synthesis and layout"), is +35.1 ps in
`gl_ld_pipe`, +11.8 ps in `gl_data_arr`, +40.1 ps in `gl_amo`, +23.7 ps
in `gl_fab` and +16.6 ps in `gl_mshr`. The state pipe and the store buffer
have no layout on these constraints, so no margin is worked out for their
boundaries.

These units have no layout that passes on the delivered RTL:

- `gl_tag_arr` small passed clock tree synthesis (one hold buffer) and
  global routing (two). Its detailed routing was ended by the machine's
  out-of-memory killer, at 20.1 GB with four threads and again at 16.1 GB
  with two, while other jobs ran beside it.
- `gl_st_buf` small was stopped in detailed routing for lack of time. Its
  last finished layout, on revision a7ac6c5 with the same unit RTL, passed
  the layout check of that revision with +11.6 ps of setup at WC and
  +27.6 ps of hold at BC. That revision measured the port delays from the
  first register by name, and its check had no test of the port reference.
- `gl_coh` small has no finished layout.
- The large `gl_ld_pipe` and `gl_data_arr` were not started for lack of
  time.

The large `gl_st_buf` (106,468 cells after synthesis), `gl_tag_arr`
(146,557), `gl_mshr` (109,711) and `gl_coh` (59,227) are synthesized and
timed by `make synth-units` but not laid out. The small `gl_tag_arr` (about
53,000 cells) took more than 16 GB in detailed routing, so a unit of twice
its size would not fit in the 24 GiB of our machines. Their small
builds are the same RTL at half the size and are in `PNR_UNITS`.

#### Hold at the data array's write data

The write data pins (`wd_in`) of the data array's bank macros are reached
from the unit's ports (`st_wdata_i`, `amo_i`, `coh_wdata_i`) through one
AO222 of the bank's port mux, with no flop in the unit. The fakeram Liberty
file asks for 50 ps of hold on `wd_in` (0.050 ns, one file for both
corners). In the small build, clock tree synthesis (with the port delays
still from the first register by name) found 617 of these endpoints up to
68.6 ps short of hold and closed them with 2,236 hold buffers, under the
flow's limit. Global routing found none short after the
port delays were measured from the earliest register.

The macros go 8 um apart (`MACRO_PLACE_HALO = 4 4`). The platform cuts
placement rows 2 um short of every macro, so at 4 um apart a channel has no
rows, and a leaf clock buffer placed there is legalized far away. In one
layout this left 231.8 ps of wire (BC) on the clock pins of four bank
macros, whose clock then came 190 ps after the latest flop. The macros'
clock now arrives within the flops' range (120 to 175 ps at BC, against
115.5 to 181.1 ps for every register).

#### Reset timing

`rst_ni` is a false path until placement has buffered it. `syn/pre_cts.tcl`
lifts the exception before clock tree synthesis, so the flow repairs the
release from then on. The report lifts it again and gives the worst recovery
and removal slack at WC and BC from OpenSTA's asynchronous path group, with
`rst_ni` at the input delays of the SDC (recovery and removal checks are on,
`sta_recovery_removal_checks_enabled`). The interface chapter, section
"Reset", states the synchronizer that the integrator must provide.

### Netlist simulations

`make netlist-test` and `make netlist-reset` simulate one build's netlist
with the fakeram models of `dv/cells`. `NETLIST_BUILD` names the build
(`gl_l1d_small`, the default, or `gl_l1d_large`), and the netlist is the
`1_2_yosys.v` that `make synth-<build>` leaves under `build/synth/<build>`,
or the file given as `NETLIST`. Each build has its own folder under
`build/netlist`. These targets are not part of `make ci`, and a missing
netlist, cell model or Liberty file fails both.

- `make netlist-test` builds the top-level testbench in Verilator around the
  netlist and runs the build's test with the seed and arguments of its line
  in `dv/tb/tests.list`. The test is `top_small_stores_random` or
  `top_large_stores_random`, and `NETLIST_TEST` can name another test of the
  same build. `NETLIST_ARGS` replaces some of its arguments (for example
  `+loads=500`). Every flop starts at a random value. The testbench's port
  checks and the reference model run as they do on the RTL. The netlist has
  none of the RTL's concurrent assertions, and the cover points of
  `dv/cover` and the coverage counters are left out, so none of these is
  checked in this run.
- The core model of `stores_random` sends each load to a load port drawn at
  random, so in the large build both load pipes carry about half the loads.
  The target runs the test with `+verbose=2`, counts the loads that each
  port answered with OK, and fails if a port of the build answered none.
- Before the build, Yosys flattens the netlist and replaces every cell by the
  logic of its function in the platform's RVT Liberty files (typical corner),
  so every flop is a plain nonblocking register. With the platform's Verilog
  cell models, a two-flop check showed Verilator letting a behavioural
  register take a cell flop's new value at the same edge, so the fakeram
  models and the testbench could race with the netlist. That image also took
  26 minutes to verilate and 25 to compile, and it ran 17 cycles a second.
- `make netlist-reset` runs `dv/netlist/gl_reset_tb.sv` in Icarus Verilog
  with the platform's Verilog cell models (the `*RVT*.v` files and `empty.v`
  of `$FLOW_HOME/platforms/asap7/verilog/stdcell`), where every flop starts
  at X. With every input idle and known, the netlist runs 2 cycles, is held
  in reset for 8 and runs 64 more. In reset every stop output must be high
  and every valid and credit output and `link_req_o` low. In the first cycle
  after reset every stop output must be low, and from then on every stop,
  valid and credit output, `link_req_o`, `sb_empty_o` and `err_irq_o` must
  be 0 or 1. A payload output is checked only while its valid is high,
  because the interface chapter leaves it undefined while the valid is low.
  With idle inputs no valid rises, so the payload registers, which have no
  reset, are not checked here.

`make netlist-test-fault` and `make netlist-reset-fault` take the same
variables. Each writes a copy of the netlist with one cell pin tied to a
constant (`dv/netlist/plant_fault.py`), runs its target on the copy, and
passes only when that run fails by the testbench's own checks. A build error
or a missing log does not count as finding the fault.

| target | planted fault | expected failure |
|---|---|---|
| `make netlist-test-fault` | D of the flop of bit 2 of the head response of the last load pipe (`ld_rsp_o[2]` in `u_rsp`) tied to 0, which clears data bit 0 of every load answered on that port | `[tb] FAIL` (the first error line is printed) |
| `make netlist-reset-fault` | RESETN of the flop of `link_req_o` in `gl_fab` tied high | `[reset] FAIL` |

On the netlists of revision 2488bf1 (the delivered RTL), from the `make
synth` runs of the table of both builds above, on the shared 8-core machine
beside unit synthesis, a layout and top-level tests. Times are wall clock
for the whole make target, flattening and image build included, except for
`make netlist-reset`, whose time is the one the target prints for the Icarus
build and the run.

| build | target | result | time (s) |
|---|---|---|---|
| small | `make netlist-test` | passes: 8,987 cycles, 2,000 loads answered on port 0, 1,500 stores, no reference model error | 532 |
| small | `make netlist-reset` | passes: 1,301 checks over 8 cycles in reset and 64 after | 45 |
| small | `make netlist-test-fault` | finds the fault: reference model data errors on port 0 from cycle 27 | 510 |
| small | `make netlist-reset-fault` | finds the fault: `link_req_o` unknown in reset, and three credit outputs unknown after it | 34 |
| large | `make netlist-test` | passes: 4,690 cycles, 1,015 loads answered on port 0 and 985 on port 1, 1,500 stores, no reference model error | 960 |
| large | `make netlist-reset` | passes: 1,301 checks over 8 cycles in reset and 64 after | 75 |
| large | `make netlist-test-fault` | finds the fault: reference model data errors on port 1 from cycle 33 | 1,108 |
| large | `make netlist-reset-fault` | finds the fault: `link_req_o` unknown in reset, and three credit outputs unknown after it | 86 |

Most of `make netlist-test` is the image build. On these netlists
Verilator turned the small build's flat netlist into 138 MB of C++ in 520 s
with 4.8 GB, and the large build's into 274 MB in 940 s with 11.0 GB, all
compiled at `-O0`. The simulations themselves took 7.6 s (small) and 11.6 s
(large).

## Verification

- `make test` runs 423 tests: the common cells (6), the fabric port (23), the
  MSHRs (30), the state pipe (82), the store buffer (25), simulations of the
  formal harnesses (12) and the top level (245, both builds, four of them
  added for coverage). The top-level testbench has a core model with a
  load queue, RETRY re-issue, kills, a TLB, a committed-store driver and an
  atomic driver, a home model with its directory and memory that follows the
  home's rules of the protocol chapter,
  peer caches that load, store and run their own LR/SC loops, random bubbles
  and stops on every channel and a cycle watchdog. The C reference model in
  `dv/ref/` checks every load value against the coherence order of its line,
  every store and atomic in the data that leaves the cache, every atomic's
  result, single writer or many readers at every change of state, and that no
  read, target, store, writeback or message is lost or duplicated. It was
  written from the specification, without the RTL, as were the unit
  testbenches of the state pipe and the store buffer. The exceptions are the
  state pipe tests of faulty victim buffer flits, owed lines, dropped
  snoops, two snoops with one id and owed data across a reset (`coh_wb_*`,
  `coh_many_owed_lines`, `coh_owing_snoop_dropped`,
  `coh_*same_id_wait_slot`, `coh_*owed_reset`), which were written beside
  the RTL, with expected values from the protocol and state pipe chapters.
- The directed tests `top_*_ack_reuse_*`, `top_large_ack_install_loop`,
  `top_*_amo_waits_for_stores`, `top_*_store_after_error_fill`,
  `top_*_owed_lines_snoop_bound`, `top_*_wbgo_*`, `top_*_wbstale_*`,
  `top_*_compdata_upgrade_wait` and `top_*_snoop_owing_line` drive, from the
  ports, the CompAck order on a reused txn, a blocked set that once stopped
  the cache for good, atomics behind a pending store, stores and loads after
  a failed fill, snoops on many owed lines, and flits that the protocol makes
  errors. Each counts that it reached its case, and each fails on the RTL of
  revision 37988a9, before these cases were mended. The reference model
  holds stores, loads and atomics to the fill error bounds of the interface
  chapter, section "Committed stores".
- `top_*_owed_link_drop` and `top_*_owed_cache_reset` drop the home's link
  acknowledge, or reset the cache, while snoops owe data. After a drop every
  SnpResp and SnpData must arrive exactly once after the new handshake, and
  after a reset none may. `top_*_amo_after_error_fill` sweeps AMOs and LRs
  from 16 cycles before to 12 cycles after the last beat of a failed
  CompData and requires OK answers from 2 cycles before the beat on.
  `top_*_sb_empty_misaligned` checks `sb_empty_o` in every cycle around
  misaligned stores. Each was shown to fail with a planted fault in a
  throwaway copy of the testbench, or with a wrong expectation.
- `top_*_kill_snoops`, `top_*_kill_notice_snoop` and
  `top_*_kill_notice_replace` kill loads around snoops and evictions that
  send notices. They fail a response shown in the cycle of a kill or the one
  after, and a notice that has not left 200 cycles after every load was
  answered or killed, and each checks that every granted copy of a line ends
  with exactly one notice. `top_*_kill_read_count` kills a load 0 to 6
  cycles after its request, with its PA beat 0 to 3 cycles late, and fails a
  read from a load killed before its PA beat. It prints how many killed
  loads sent a read (28 of 56 in both builds).
- Use case 4 (`top_*_amo_random_*`) mixes loads, stores, every atomic and CBO
  and a flush-all every 80 to 150 atomics, with three peers contending for
  twenty lines. `top_*_amo_reset_s85` runs the same traffic with a flush-all
  every 15 atomics and resets the cache six times, each while a flush-all, a
  CBO or an AMO, LR or SC is in flight, with a load on every port and a store
  waiting for the first cycle after each reset. Transfer equivalence
  (`top_*_equiv`, `top_*_equiv_stores*`) runs each seed without and with
  bubbles on every channel and compares each port's final responses in
  program order and the home's memory image.
- On revision 2488bf1 we ran 31 random rows with new seeds, 23 each in the
  small build and 22 in the large, and three more rows with 15 in both
  builds. Every failure was traced to the testbench. Three seeds of the
  large build found its faults, which are mended, and each is now a row:
  `top_large_link_reset_idle` (the drain ended in a reset cycle before the
  core model's load for the first cycle after it),
  `top_large_link_reset_notice` (a replacement notice that leaves before a
  reset clears its Evict was counted as extra) and
  `top_large_amo_reset_s85_stale_register` (a register request offered in a
  reset cycle transferred after it, and its response was taken by the next
  access). Equivalence runs of two rows with one seed, started at once,
  shared their trace files, so the trace names now carry a digest of the
  arguments, and those runs are not counted.
- The kill tests (`top_*_kill_merge_first_beat`, `top_*_kill_at_beat`,
  `top_*_kill_before_answer`, `top_*_kill_younger_fill_lines` and
  `top_*_kill_reuse_id`) place kills in chosen cycles around a fill. The home
  answers with a fixed latency, so each episode is planned from its read on
  REQ, and the kill and the loads are swept over a few cycles around the
  case. Every episode is classified from the cycles seen at the ports (DAT in
  beats, requests, PA beats, the kill and responses). A test fails when no
  episode reached its case, and a response of a covered load fails in the
  cycle it transfers. In the MSHR testbench, `mshr_kill_large` and
  `mshr_kill_small` require kills that meet a miss as it is accepted, a
  first beat, an answer pick, a stopped and a taken answer, and loads of two
  lines with beats in, as well as a notice mark in the cycle after a kill.
  They fail an answer shown in the cycle after a kill that covers it.
- In `top_*_grant_*` the home answers one chosen read with a grant that does
  not fit it (M to a ReadShared, S to a ReadUnique or a converted Upgrade, I,
  O or an unused code, and two of them with the error flag). The tests check
  the error registers, the state installed as later stores, snoops and loads
  see it, and that every load, store and atomic waiting on the read completes.
- `make model` runs the protocol model at two caches and two lines (290,612
  states, no error) and the state pipe model of one set in two copies with
  four-cycle locks, both without error and with every cover point hit
  (`model/README.rst`). In one copy the home sends SnpShared only (1,546,502
  states). In the other it sends SnpUnique only and a load miss opens only
  while no other read or fill is open (823,181 states). From a clean build
  folder the whole target took 133 s on revision 600d364 while a unit
  synthesis (`make synth-unit-coh-small`), a layout and a netlist
  simulation ran beside it (load 8.6 to 9.5), and 268 s at a load of 12 to
  14 with three busy processes added, both within its 300 s limit. The state pipe model has the install
  grant, the CompAck held until the install and the owed read-out order, and
  with the install grant switched off it finds the store that asks twice.
  `make model-protocol3` checks the protocol model at three caches and two
  lines without its liveness property and finds no error in 19,863,659
  states, and `make model-state-pipe-full` runs the whole state pipe model
  (8,072,177 states, no error, 476 s on two threads on revision 992f146).
  The model files and the Makefile's model targets have not changed since
  600d364 and 992f146.
- `make formal` proves with SymbiYosys that the elastic buffer, the FIFO and
  the credit link lose, duplicate and reorder nothing (unbounded), that the
  fabric port takes every snoop and answers it while REQ and DAT out have no
  credit (unbounded), that the store buffer keeps at most one open entry per
  line, asks and is granted in program order per line and never puts one line
  in two lock slots (four entries, k-induction), that the state pipe never
  lets a store lock slot share its line with another store or atomic lock
  slot (both builds, k-induction at depth 4, `make formal-coh_lock`), and
  that no two MSHRs, queued misses or fill buffer lines hold one line (small
  build, bounded at 7 cycles). It also proves mutant m28 equivalent to the
  flush walker (`make formal-m28`). Each property runs as a concurrent
  assertion in the simulations of `dv/formal` as well, and `gl_coh` asserts
  one owner per locked line as `a_one_lock_owner` in every simulation.
- `make test` builds its images with Verilator line coverage (which counts
  branches too) and the cover points of `dv/cover`, and every test writes its
  counts to a folder of its own. `make coverage` merges them with
  `verilator_coverage`, reports lines and branches of every RTL file, and
  fails below 90% of either, when a cover point was never hit, or when a test
  that ran left no counts. The proof harness simulations in `dv/formal` are
  built by the formal Makefile without counters and are not counted. A line
  or branch counts once per source position, hit if any instance in any build
  hit it. Every exclusion is in `dv/cover/exclusions.tsv` with its reason, and
  tests added only for coverage are in `dv/cover/tests.list`.
- The counters cost time. We built the large top-level image both ways side
  by side on a loaded machine (`make -C dv/tb build` with `COVERAGE` 0 and
  1): 560 s plain and 677 s with counters, 21% more. The image of
  `top_large_amo_random_s3`, run by hand with its arguments, took 6.0 to 6.9 s
  of CPU time plain and 10.4 to 10.8 s with counters, so a test runs about
  1.6 to 1.7 times as long. This is still less than running every test twice.

- The figures below are from `make coverage` in the last `.ci/run` on a
  clean clone, over every test of the lists except the known failures and
  the proof harness simulations. `make coverage` prints the figures of each
  file. That run was on revision 89aceb7.

  | figure | hit | counted | share | target |
  |---|---|---|---|---|
  | lines | 1,569 | 1,571 | 99.9% | 90% |
  | branches | 883 | 888 | 99.4% | 90% |
  | cover points | 79 | 82 | | all, or listed with a reason |

- No random test hits `c_clean_pin_o_invalid` (SnpInvalid on a line pinned
  by a WriteClean in O). `top_*_clean_pin_o_invalid` in `dv/cover/tests.list`
  reaches it
  with a home that keeps every rule: the home takes a peer's Upgrade before
  the WriteClean, so the SnpInvalid meets the pinned line, and then answers
  the WriteClean with WbStale.

- The cover points are cover properties, and one covergroup for the sticky
  error causes, bound into `gl_coh_decide` and `gl_l1d` from `dv/cover`. They
  cover every transient condition of the snoop table under each snoop that
  the home's grant rules can send, the hold window, each rare ordering of use
  case 5, all MSHRs busy, a full store buffer, fill buffer and victim buffer,
  every atomic op in both widths, every CBO in every stable state, each
  sticky error cause and the error answers of loads and atomics, a flush-all
  with misses in flight, and a reset during misses, all MSHRs busy, stores,
  an atomic, a flush-all, victims and a snoop. Nothing counts before the first
  reset ends. The points never hit are listed with their reasons in
  `dv/cover/known_unhit.txt` and in the known issues.

- `make mutants` applies each row of `dv/mutants/table.tsv` (deliberate test
  bugs, one line each) to a copy of the RTL and runs the test named in its
  row. The table holds 30 rows drawn by `scripts/mutants_draw.py` across
  the units, 15 of them in control logic, and `make ci` runs all of them. The
  19 rows of the units with testbenches of their own (the common cells,
  `gl_fab`, `gl_mshr`, `gl_coh` and `gl_st_buf`) build their unit
  testbench. The 11 rows of the load pipe, tag array, data array and atomic
  unit build the top-level testbench, on the small build wherever its test
  kills the mutant (nine rows) and on the large build for m25, which only the
  large build's test kills, and m28. These images are compiled at `-O0`,
  without module inlining, and through ccache. The first build of each image
  fills the cache, and the others wait for it, so a mutant that changes only
  the C++ of its own module recompiles a few files (about 20 s). A mutant that
  changes a module's header, which the precompiled header holds, still
  recompiles every file.
- Of the 30 rows, 27 are killed. m20 in `gl_st_buf`, which changes only the
  reset value of a payload flop, and m23 in the load pipe are waived with
  their reasons in the table (the two allowed waivers). m28, which removes
  the reset of the flush walker's step counter, survives every test and is
  proved equivalent by `make formal-m28`, a k-induction over a miter of the
  walker and its mutant from any reset, which the mutant run calls for that
  row. m25, m27 and m30 survived the test first named in their rows and name
  the test that kills them.
- These are the figures of the last `.ci/run` (revision 89aceb7), which
  prints "27 killed, 1 proved equivalent, 2 waived" and fails above two
  waived rows. Every row's old text is still in its file, and a row whose
  text is gone fails the run.

## Throughput analysis

We size queues and credits from the marked graph of each loop, as in
"Synchronous Elastic Systems", section "Early evaluation and performance
analysis": a loop with T tokens and a latency of L cycles carries at most T/L
items a cycle, and the throughput of the system is the minimum of that ratio
over its loops.

| loop | tokens | latency (cycles) | ratio | needed |
|---|---|---|---|---|
| MSHR: read on REQ, 40-cycle fill, last beat frees the MSHR, queue head reallocates, read leaves | 16 MSHRs (8) | 40 + 1 receive buffer + 1 reallocation + 1 REQ flit register = 43 | 0.372 (0.186) | 0.36 (0.18) |
| DAT in credit: home flit register, receive buffer, credit register, home credit register | 6 entries | 4 | 1.5 beats | 0.744 beats |
| fill buffer: first beat to install done | 6 lines (2) | about 11.6 at full rate | 0.52 (0.17) fills | 0.372 (0.186) |
| state pipe: an install takes a first pass and a second pass, and the second pass may use the row-write cycle | 1 pipe | 2 T0 slots | 0.5 installs | 0.372 |
| load response buffer: entry reserved in S2, freed at the response transfer | 4 entries | 3 with a mispredict in the way | 1 response a cycle with one entry spare for a fill answer | 1 response a cycle per pipe |

- The MSHR loop sets the streaming bound. The pending-miss queue's head takes
  an MSHR in the cycle it frees, so no load-pipe cycle is in the loop.
- An install first needed three T0 cycles (first pass, the cycle in which T2
  writes the row and the shadow copy cannot be read, second pass), a limit of
  0.333 fills a cycle. The second pass reads no row, so it now goes in the
  row-write cycle. Four fill buffer lines then held the large build to 0.346,
  and six lines reach 0.369.
- DAT in needs at least three entries for one beat a cycle on its 4-cycle loop
  and has six. Two entries would give 0.5 beats a cycle, below the 0.744 that
  streaming needs.
- REQ carries a read and an Evict per fill, 0.744 flits a cycle. Its credits
  are the home's, which must advertise at least 0.8 times its own loop latency
  (the testbench's home gives 8).
- Snoops use their own receive buffer, the shadow tag copy and an RSP slot, so
  neither REQ nor DAT credits are in their loop.

## Release 1.0

Release 1.0 contains both builds of the table above, `gl_l1d_large` and
`gl_l1d_small`, and no others. Its `ID` register reads 1 in `VERSION_MAJOR`
and 0 in `VERSION_MINOR`, above the build constants (chapter "Interface",
section "Registers"), and `sw/gl_l1d_regs.h` gives the same fields.

The release has the features of the requirements:

- The load pipes, with bank select, the micro-tag way predictor, mispredict
  replay, store-to-load forwarding and the kill of squashed loads, which the
  MSHRs apply one cycle after the pipes.
- The coalescing store buffer, which commits in program order per line and
  asks for write permission.
- The tag and state arrays with their duplicate snoop tag copy and tree
  pseudo-LRU.
- The MSHRs with up to 8 targets each, the pending-miss queue, the fill
  buffer, and fills that answer the critical beat first.
- The state pipe with the stable and transient MOESI states, snoops against
  the MSHRs and the victim buffer, the conversion of an Upgrade to a read for
  a unique copy, and eviction notices to the core's load queue.
- The fabric port with its six credit links, the link handshake and a snoop
  path that never waits behind requests.
- LR and SC with the hold window, the AMOs, CBO clean, flush and inval,
  flush-all, and the registers of the interface chapter.

We verify the release with `make ci`, which runs `lint`, `test`, `elab`,
`coverage`, `formal` and `mutants` as described under Build and test. The
figures of each target are given under Measured results and Verification,
next to the target or test that printed them. `make model`, `make synth`,
`make pnr` and the netlist simulations run outside CI, and what they have
covered is given under Verification and Synthesis and layout.

The delivered RTL is that of revision 2488bf1. The figures of `make ci`,
the measured results, synthesis and the netlist simulations were taken on
it, and each layout names the revision it was laid out on and why it still
holds. The model checks depend on the models alone, which have not changed
since their runs. Times and sizes of the tools themselves, such as image
builds, were measured on earlier revisions and are given as a guide.

The tests that fail, the targets that are missed or not measured, and the
parts not yet run are listed under Known issues.

## Known issues

Every test of `make test` passes. `dv/known_failures.txt`, which the test
runner reads, would list a test that fails with its reason, and lists none.
Cover points that no test reaches yet are listed with their reasons in
`dv/cover/known_unhit.txt`, which `make coverage` reads in the same way.

| item | reason |
|---|---|
| Three cover points are never hit | The three points of a snoop meeting a converted Upgrade cannot be reached by a home that keeps obligations H2 and H6 of the protocol chapter. The snoop that converts the Upgrade removes the cache from the directory, and only the Upgrade's own answer lists it again, so no later snoop can find the MSHR converted. This was checked against the chapter and not proved. `make coverage` names each point it did not see. |
| The MSHR formal proof is bounded at 7 cycles | Induction does not close: k-induction at depths 1 and 2, in the clocked and the immediate form, and `abc pdr` were tried (`formal/README.rst`), and 8 cycles do not finish in 10 minutes. Simulation of the same properties runs in `make test`. |
| The state pipe model leaves out the turn of the lowest sources, CBOs, WriteClean, the flush walker, the store buffer's lock slot reservation and a MissRetry of the hand-over Upgrade | `make model` runs two copies of the model, which must finish within its 300 s limit (268 s at a load of 12 to 14), and these parts would not fit. Neither copy has a line that meets both snoop kinds (an O line that a SnpUnique invalidates, or an Upgrade from O that it converts) or a SnpUnique while a load miss is open beside another read or fill. Only `make model-state-pipe-full` checks those. With one open snoop at most one line owes data, so the oldest-first order of owed lines is in the model but not exercised. `model/README.rst` lists what each run covers. |
| The protocol model's liveness pass is not run at three caches and two lines | `make model-protocol3` checks the safety invariants and deadlock freedom (19,863,659 states, 5,107 s of search on two threads). Its liveness pass does not finish there, and `make model` runs two caches. |
| `make pnr` has not passed on the delivered RTL | Of `PNR_UNITS`, `gl_mshr` small passes on the delivered RTL, and `gl_ld_pipe`, `gl_data_arr`, `gl_amo` and `gl_fab` small pass with the current constraints, each laid out on an earlier revision whose unit RTL and constraints are those of the delivered one. `gl_tag_arr` small passed clock tree synthesis and global routing, and the machine's out-of-memory killer ended its detailed routing twice, above 16 GB. `gl_st_buf` small was stopped in detailed routing for lack of time, and its last finished layout (a7ac6c5, same unit RTL, earlier constraints and check) passed that revision's check. `gl_coh` small has no finished layout, and the large `gl_ld_pipe` and `gl_data_arr` were not laid out for lack of time. The large `gl_st_buf`, `gl_tag_arr`, `gl_mshr` and `gl_coh` are not laid out because of their size. |
| `gl_mshr` alone in the large build misses its unit budget by 31.9 ps | `make synth-unit-mshr-large` times the path from `miss_req_i` to `perm_res_o` at 1,073.5 ps against the 1,041.6 ps that the port budgets leave a path through a unit (section "Units"). The large build as a whole has +160.1 ps on its worst path, so the miss is in the split of the cycle between units, not in the block. |
| `make ci` took 35 minutes in its last run, above the half hour it aims at | The run shared the 8 cores with a layout on four threads. Its test and mutant targets took 1,005 s and 1,000 s, against 706 s and 629 s in the run before it, which had 23 fewer tests and ran beside a layout and a top-level test run (section "Build and test"). It was not run again on an idle machine, so how much of the time is load is not known. |
| The snoop budget does not bound snoops already queued on SNP in | The state pipe chapter's budget gives 15 cycles after a lock and `LR_HOLD` + 19 after a hold window and its SC, which is why `LR_HOLD` is limited to 12. Snoops queued ahead of a snoop add their own T0 cycles. The longest answer in any test is in the measured results. |
| A woken store or atomic has no cycle bound when every MSHR is busy | The install grants the waiting store or atomic, so it sends at most one ReadUnique or Upgrade. When the hand-over Upgrade of a fill in S gets MissRetry, the target asks again later, bounded only by the hold of load misses in the MSHRs. A home that grants S to every ReadUnique makes a store retry without limit, which is a protocol error of the home. |
| The longest waits at a data bank are argued, not proved | The bounds of the state pipe chapter, section "Line locks", are checked by assertions in every test. The unit tests reach 5 of the 6 refused asks of a replay and 7 of the 10 cycles of an S1 read. |
| WbData and SnpData from a victim buffer line have no stated bound | They rank below the snoop data buffer lines at DAT out. |
| A CompData that follows a Comp taken as a grant error can be taken by the next read | Once the MSHR carries a new read on the same `txn`, late beats of the read answered by Comp look like the new read's data. A Comp that arrives while a clean beat of the read still waits in the DAT in receive buffer is taken this way too, because only beats taken by the MSHR or flagged beats reported by the port count. The protocol chapter, section "Grant checks", says so. |
| Owed snoop data can wait up to 1,567 cycles (1,237 in the small build) once DAT out accepts | Every snoop id can owe data at once, and DAT out sends one line every two cycles, so the last of 64 owed lines waits behind 63 others (chapter "State pipe", section "Owed data"). The home keeps those lines busy meanwhile. The longest wait in `coh_owed_bound` was 167 cycles. |
| No test checks that a dropped snoop leaves the reservation alone | Design review row R58. The interface chapter excludes dropped snoops from the reservation rule, and the state pipe tests of dropped snoops do not model the atomic unit. |
| A drop of the link's acknowledge discards inbound flits | The receive buffers are emptied while the link is down, so a snoop still in the SNP receive buffer is never answered (design review row R59). The interface chapter, section "Reset of the home", makes a home that drops `link_ack_i` without resetting the cache wait for every SNP credit first. No test drops the link with a flit in a receive buffer. |
| Assertions are off around each faulty flit in the protocol error tests | Verilator ignores the scope of `$assertoff`, so the unit and top-level tests that send a flit the protocol makes an error switch every assertion off for a few cycles (40 in the top-level tests) around it. Only the port checks and the reference model run in that window. |
| DAT in beats of two CompData must not interleave | The home must keep both beats of one CompData together; the cache does not check it. |
| `gl_coh.sv`, `gl_mshr.sv`, `gl_l1d.sv` and `gl_amo.sv` are past about 600 lines | Most of their length is ports, wiring between the stage and buffer modules, and assertion blocks; the decision logic is in the submodules. |
| Micro-tags held in flops | 8 Kibit, above the 4,096-bit rule for arrays in flops, because two pipes read them and three sources write them in one cycle. |
| A kill reaches `ld_rsp_valid_o` through logic | The specification lets a kill remove a response in its own cycle, so this output is not purely registered. The SDC gives that path its own budget. |
| The home model's final sweep handles at most 64 lines held by the cache | It snoops every held line at once and runs out of snoop ids above that, so random tests keep their line pools small. |
| The reference model does not know which stores a fill error dropped | A fill error may drop any leading run of the line's live stores that transferred less than the bound of the chapter "Interface", section "Committed stores" (`FillErrorBound` in `dv/tb/gl_tb_pkg.sv`), after the fill's last beat, because the store buffer's entry bounds do not show at the ports. A store from that bound on must be performed, and loads and atomics sent within that section's bounds must not get ERROR from the fill. |
| Coverage counts a line once per source position | A line or branch is hit if any instance in either build hit it, so a line reached only in one build counts as covered in both. |
| The exact notice balance per line is checked in the kill and notice tests only | `top_*_kill_snoops`, `top_*_kill_notice_*` and `top_*_kill_read_count` require exactly one notice for every granted copy of a line. The other top-level tests match replacement and maintenance notices to each line's Evicts and WriteBacks exactly only in runs without a reset or an all-lines notice, and otherwise only bound them from above. Snoop notices are bounded in total by the snoops that took a line. |
| The home model sends no snoop while its link is down | After the home drops its acknowledge it still lists the cache as a holder, so `top_*_owed_link_drop` keeps the peers from asking for lines during the drop. |
| The end-of-test wait for quiet notices has no cycle limit | If a notice stays shown and stopped, the top-level test hangs until the test runner's 900 s time-out, which fails it, and output not yet flushed is lost. |
| The hold margin between units is 24 ps short of checked | Inputs assume a far flop's clock-to-output delay of 34 ps, while outputs are held only to -10 ps, both from the unit's earliest register clock at BC, so 24 ps of the hold budget between two units is covered by neither unit's check. When the block's tree reaches both units' clock ports together, a path from unit S to unit R has real hold slack of at least R's input hold slack, plus S's earliest register clock less R's, less 24 ps, all at BC (section "Synthesis and layout"). Between the units laid out, this is negative into the two whose trees are deeper: into `gl_data_arr`, -66.4 ps from `gl_ld_pipe` (11.8 + 61.3 - 115.5 - 24) and -61.0 ps from `gl_amo`, and into `gl_mshr`, -71.6 ps from `gl_ld_pipe` (16.6 + 61.3 - 125.5 - 24) and -41.2 ps from `gl_fab`. Those boundaries are not shown safe unless the block's tree reaches those units' clock ports that much earlier, or hold buffers are added there. The other pairs laid out have +10.7 to +75.3 ps. |
