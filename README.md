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
        | gl_ld_pipe x NumLdPipes   |<----+   | gl_st_buf     gl_amo     |       |
        | S1 micro-tag, S2 compare, |         | (not built yet)          |       |
        | S3 replay, response buf   |         +--------------------------+       |
        +--+--------+--------+------+                                            |
           |        |        | miss / fill answers                               |
   +-------v--+ +---v------+ +v-----------------+    install, views   +-----------+--+
   |gl_tag_arr| |gl_data_arr| | gl_mshr          |<------------------>| gl_coh       |
   |tag copies| |8 banks,   | | MSHRs, pending   |                    | state pipe   |
   |state,    | |arbiters   | | queue, fill buf  |                    | T0-T2, victim|
   |utag, LRU | +-----^-----+ +--------+---------+                    | and snoop    |
   +----^-----+       |  line port     | REQ, CompAck, CompData, Comp | data buffers |
        |  shadow read, row writes     |                              +---+----------+
        +------------------------------+------------------------------+   | snoops, SnpResp,
                                       |                                  | Evict/WB, DAT out
                               +-------v----------------------------------v--+
                               | gl_fab: six credit links, link handshake    |
                               +-----+------+------+------+------+------+----+
                                    REQ    SNP   RSPo   RSPi   DATo   DATi    link req/ack
```

## Design

- Every channel, inside and at the ports, is a valid/stop channel as in
  "Synchronous Elastic Systems" (Kishinevsky and Cortadella), section "Basics
  of elastic systems". Ports and long links use two-entry elastic buffers.
- A load takes three cycles from request to response when the micro-tag way
  predictor is right and four when it is wrong. The core's squash of a load is a
  kill (an anti-token) that removes it in every stage, in the response buffer
  and as an MSHR target.
- Misses go to 16 (8) MSHRs of up to eight targets, with a pending-miss queue
  beside them. The critical beat is answered first.
- The state pipe in `gl_coh` is the only writer of tags and line state. It
  takes snoops, installs and upgrades, keeps victim and snoop data buffers, and
  orders eviction notices after the load responses that read the old line.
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

which runs `lint` (Verilator `-Wall` and slang on each build), `test` (every
unit and top-level test, `dv/run_tests.sh`) and `elab` (Yosys with the slang
frontend, failing on any latch, combinational loop, undriven or multiply driven
net). `.ci/run` checks the tools, installs what Debian provides, and calls it.
Outside CI, `make model` runs the Murphi models with rumur.

Tools: Verilator 5.052, slang 11, Yosys with `read_slang`, GNU make, gcc, and
rumur for `make model`.

## Measured results

Each figure is printed by the named test of `make test` (fixed seeds, both
builds). The targets are the requirements' figures.

| use case | figure | large | small | target (large / small) | test |
|---|---|---|---|---|---|
| 1, streaming misses, 40-cycle fill | fills per cycle | 0.369 | 0.186 | 0.36 / 0.18 | `top_*_stream` |
| 1 | marked-graph bound | 16/43 = 0.372 | 8/43 = 0.186 | | `top_*_stream` |
| 2, hits at full width | loads per cycle | 1.821 | 0.999 | 1.7 / 0.95 | `top_*_hits` |
| 3, a missing snoop every 4 cycles | loads per cycle | 1.804 (1.810 alone) | 0.999 (0.999 alone) | within 5% | `top_*_hits_snoops` |
| 3, snoop answer with REQ and DAT held | longest, cycles | 14 | 11 | 32 | `top_*_snoop_bound` |

Load-to-use latency over every load of `top_*_hits` (bank conflicts,
mispredicts and tag-write stalls included):

| cycles | 3 | 4 | 5 | 15 |
|---|---|---|---|---|
| large, loads | 3525 | 459 | 13 | 3 |
| small, loads | 3995 | 2 | 2 | 1 |

The 4-cycle loads of the large build are mostly bank-conflict losers. A
mispredicted hit on a load without a conflict is not measured on its own yet
(see known issues).

Synthesis and timing after synthesis, from `make synth` (Yosys with the slang
frontend and the OpenROAD flow's synthesis for ASAP7, fakeram macros for the
data banks and tag rows, OpenSTA at the slow corner WC with a 2.604 ns clock
and no wire load). This run was made on the RTL as it stood before the last
changes to the state pipe, the MSHRs and the tag array in this release, so it
has to be repeated.

| build | cells | macros | area (um2) | worst setup slack (ps) |
|---|---|---|---|---|
| `gl_l1d_large` | 322,022 | 41 | 75,526 | +431 |
| `gl_l1d_small` | 145,491 | 20 | 36,200 | +605 |

## Verification

- `make test` runs 129 tests: the common cells (6), the fabric port (22), the
  MSHRs (14), the state pipe (21), simulations of the formal harnesses (7)
  and the top level (59, both builds). The top-level testbench has a core
  model with a load queue, RETRY re-issue, kills and a TLB, a home model with
  its directory and memory that follows the home's rules of the protocol
  chapter, peer caches, random bubbles and stops on every channel and a cycle
  watchdog. The C reference model in `dv/ref/` checks every load value, single
  writer or many readers at every change of state, and that no read, target,
  writeback or message is lost or duplicated. It was written from the
  specification, without the RTL.
- `make model` runs the two Murphi models (`model/README.rst`). The protocol
  model covers two caches and two lines (857,083 states) and the state pipe
  model one set (4,148,824 states). Both find no error.
- `make formal` proves with SymbiYosys that the elastic buffer, the FIFO and
  the credit link lose, duplicate and reorder nothing (unbounded), and that no
  two MSHRs, queued misses or fill buffer lines hold one line (small build,
  bounded at 7 cycles). It takes about 4 minutes and is not part of `make ci`.
- `make mutants` applies each row of `dv/mutants/table.tsv` (deliberate test
  bugs, one line each) to a copy of the RTL and runs the test named in its
  row. The rows drawn so far cover the units with tests of their own: 3 in the
  common cells, 4 each in `gl_fab`, `gl_mshr` and `gl_coh`. All 15 are
  killed. `make ci` includes it.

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

## Known issues

Every test of `make test` passes. A failing test would be listed here and in
`dv/known_failures.txt`, which the test runner reads.

| item | reason |
|---|---|
| Store buffer and store pipe not built | `st_stop_o` and `sb_empty_o` are held high, loads see no forwarded bytes. |
| Atomics, CBOs and flush-all not built | `amo_req_stop_o` is held high. |
| Register file not built | `reg_req_stop_o` is held high, the way predictor is always on and `err_irq_o` is low. The sticky errors exist in the units but cannot be read. |
| Upgrades, dirty lines, WriteBack, owed snoop data and the O state are not reached at the top | They need stores. The state pipe's unit test covers them. |
| Model counterexamples that need stores, upgrades, CBOs or LR/SC have no top-level test | Those units are not built. The home model already implements its side. The list is in the protocol and state pipe chapters. |
| Mispredicted-hit latency not measured in isolation | Needs the predictor enable bit of the register file. The 3-cycle and 4-cycle paths are seen in the latency distribution. |
| Micro-tag written at install from PA[27:12] | The install carries no virtual page bits, so a newly installed line mispredicts on its first hit when VA and PA page bits differ. |
| A snoop reserves an owed-data slot (8) besides its RSP slot | Snoops stop at T0 once eight owed lines wait behind a stopped DAT out. |
| State pipe model lacks the second pass in a row-write cycle | The RTL admits a second install pass in the cycle T2 writes a row; the model still admits nothing then. |
| Protocol model checked at two caches and two lines | Three caches and two lines do not finish in five minutes; three caches at one line is run by hand. |
| DAT in beats of two CompData must not interleave | The home must keep both beats of one CompData together; the cache does not check it. |
| Synthesis figures are from an earlier revision of this release | The run takes about an hour for the large build and was not repeated after the last RTL changes. No placement or wire load yet. |
| Cell count far above a whole-block layout | 322,022 cells in the large build, mostly the micro-tags and state in flops of `gl_tag_arr` and the target lists of `gl_mshr`. Layout must go unit by unit. |
| Micro-tags held in flops | 8 Kibit, above the 4,096-bit rule for arrays in flops, because two pipes read them and three sources write them in one cycle. |
| A kill reaches `ld_rsp_valid_o` through logic | The specification lets a kill remove a response in its own cycle, so this output is not purely registered. |
| MSHR formal proof is bounded at 7 cycles | Induction does not close, and 8 cycles do not finish in 10 minutes. Simulation of the same properties runs in `make test`. |
