Microarchitecture
=================

This note fixes the channels between the units of ``gl_l1d`` and the
conventions every unit follows. Port lists inside a unit are the designer's.
The types named here are in ``gl_pkg``.

Conventions
-----------

* Every channel is a valid/stop channel in the sense of "Synchronous Elastic
  Systems", section "Basics of elastic systems": a transfer happens in a cycle
  where ``valid`` is high and ``stop`` is low. A sender that raises ``valid``
  keeps it and its data stable until the transfer (persistence). ``stop`` may
  depend on ``valid`` only through registered state, never combinationally on
  the same-cycle ``valid`` of that channel.
* A lookup port (a compare that answers in the same cycle) has no handshake.
  It is named ``<name>_*_i`` for the question and ``<name>_*_o`` for the answer.
* Signals end in ``_i`` and ``_o``; registers in ``_q`` with next state ``_d``.
  Clock ``clk_i``, reset ``rst_ni`` (active low, asynchronous) on every unit.
* Ways are numbered with ``WayW`` bits (4) in both builds; the small build uses
  ways 0 to 7. A bank row is ``{set, way}``.
* Parameters of every unit: ``parameter gl_cfg_t Cfg = GlCfgLarge``.

Units and their files
---------------------

======================== ==========================================================
file                     contents
======================== ==========================================================
``gl_pkg.sv``            configuration, core and fabric types, internal channel types
``gl_eb.sv``             two-entry elastic buffer
``gl_fifo.sv``           FIFO with valid/stop on both sides
``gl_rr_arb.sv``         round-robin arbiter
``gl_prio_arb.sv``       fixed-priority arbiter
``gl_credit_tx.sv``      credit counter of an outbound link
``gl_credit_rx.sv``      receive buffer and credit return of an inbound link
``gl_ram_1p.sv``         one-port RAM wrapper, no write mask
``gl_ld_pipe.sv``        one load pipe (S1 to S3), response buffer
``gl_tag_arr.sv``        tag SRAM copies, state flops, micro-tags, pseudo-LRU
``gl_data_arr.sv``       eight data banks and their arbiters
``gl_mshr.sv``           MSHRs, pending-miss queue, fill buffer
``gl_coh.sv``            state pipe, snoops, installs, victim and snoop data buffers
``gl_fab.sv``            six fabric links, link handshake
``gl_st_buf.sv``         store buffer and store pipe
``gl_amo.sv``            atomics, maintenance, flush walker, registers
``gl_l1d.sv``            top
======================== ==========================================================

Common cells
------------

``gl_eb #(type T)``: ``valid_i, data_i (T), stop_o`` in, ``valid_o, data_o,
stop_i`` out. Two entries, full throughput, ``stop_o`` and ``valid_o`` come
from flops.

``gl_fifo #(type T, int unsigned Depth)``: same ports as ``gl_eb`` plus
``count_o``. ``stop_o`` is high when full. Depth is at least 2.

``gl_rr_arb #(int unsigned N)``: ``req_i[N]``, ``advance_i`` (the grant was
used), ``gnt_o[N]`` one-hot, ``gnt_index_o``. The pointer moves past the
winner when ``advance_i`` is high.

``gl_prio_arb #(int unsigned N)``: ``req_i[N]``, ``gnt_o[N]``, index 0 wins.

``gl_credit_tx #(type T, int unsigned MaxCredits)``: the inside is a
valid/stop channel; the outside is ``valid_o``, ``flit_o`` (registered) and
``credit_i``. ``enable_i`` low (link down) clears the counter and holds the
channel stopped.

``gl_credit_rx #(type T, int unsigned Depth)``: the outside is ``valid_i``,
``flit_i`` and ``credit_o`` (registered); the inside is a valid/stop channel.
When ``enable_i`` rises the receiver returns ``Depth`` credits, one a cycle;
afterwards it returns one credit for every entry that leaves. ``enable_i`` low
empties the buffer and drops arriving flits.

``gl_ram_1p #(int unsigned Rows, int unsigned Width)``: ``req_i, we_i,
addr_i, wdata_i``, ``rdata_o`` one cycle after a read. The simulation model is
behavioral; under ``SYNTHESIS`` it tiles the ASAP7 fakeram macros. Contents are
not reset.

Channels between units
----------------------

Load pipe and tag array (per pipe ``p``)

* S1 tag read: ``tag_rd_i[p]``, ``tag_rd_set_i[p]``; ``tag_rd_gnt_o[p]`` is
  low in a cycle when the state pipe writes a row, and the pipe then holds S1.
  The row (``NumWays`` tags of ``TagW`` bits) is on ``tag_rd_row_o[p]`` the
  next cycle.
* S1 micro-tags: ``utag_set_i[p]`` gives ``utag_row_o[p]`` (``NumWays`` x
  ``UtagW``) and ``utag_valid_o[p]`` (way not in I) in the same cycle. A way
  in I never predicts. Training: ``utag_train_i[p]``, set, way, hash.
* S2 state: ``state_set_i[p]`` gives ``state_row_o[p]`` (``NumWays`` x
  ``gl_moesi_e``) in the same cycle. A way hits in any state but I.
* Hit touch: ``plru_hit_i[p]``, set, way.

Load pipe and data array (per pipe ``p``)

* S1 read: ``s1_req_i[p]``, bank, row; ``s1_gnt_o[p]`` in the same cycle;
  data on ``s1_rdata_o[p]`` the next cycle.
* S2 replay read after a mispredict: ``s2_req_i[p]``, bank, row; fixed
  priority over everything but the other pipe's replay; data the next cycle.

Bank priority, highest first: replay reads of pipe 0 then pipe 1; store and
atomic writes (their line is locked, so they must land); state pipe line
operations (install write, victim, snoop or clean read, all eight banks at one
row, granted only whole); store and atomic reads; S1 reads, round-robin between
the pipes.

Load pipe and MSHRs (per pipe ``p``)

* S2 miss: ``miss_valid_i[p]``, ``miss_req_i[p]`` (``gl_miss_req_t``) and the
  same-cycle answer ``miss_res_o[p]`` (``gl_miss_res_e``). The compare covers
  the MSHRs, the pending-miss queue, the fill buffer and the victim buffer.
  When both pipes miss on one line in one cycle, pipe 1 merges into pipe 0's
  entry.
* Fill answers: ``fill_valid_o[p]``, ``fill_rsp_o[p]`` (``gl_fill_rsp_t``),
  ``fill_stop_i[p]``. The pipe aligns the word and merges it into its response
  buffer.
* Kill: every pipe and the MSHRs see ``ld_kill_valid_i`` and ``ld_kill_i``.

MSHRs and fabric port

* REQ (reads and upgrades): ``req_valid_o``, ``req_flit_o``, ``req_stop_i``.
* DAT in: ``dat_valid_i``, ``dat_flit_i``, ``dat_stop_o``.
* Comp: ``comp_valid_i``, ``comp_flit_i``, ``comp_stop_o``.
* CompAck: ``ack_valid_o``, ``ack_flit_o``, ``ack_stop_i``.

MSHRs and state pipe

* Install: ``inst_valid_o``, ``inst_o`` (``gl_install_t``), ``inst_stop_i``.
  ``inst_done_i`` with ``inst_done_kind_i`` and ``inst_done_index_i`` when the
  state pipe has written the line's state; a fill buffer entry then frees, and
  an upgrade sends its CompAck.
* Fill buffer view: ``fb_valid_o``, ``fb_line_o``, ``fb_state_o`` and
  ``fb_data_o`` (512 bits) per entry; the state pipe changes a waiting granted
  state after a snoop with ``fb_snoop_i``, index and new state.
* MSHR view: ``mshr_valid_o``, ``mshr_line_o``, ``mshr_upgrade_o`` per entry;
  ``upg_convert_i`` with an index turns an upgrade whose line a snoop removed
  into a read-unique that expects CompData.
* Permission misses of stores and atomics: ``perm_valid_i``, ``perm_req_i``
  (``gl_miss_req_t``), same-cycle ``perm_res_o``.
* Victim buffer view for the allocation compare: ``vb_valid_i``,
  ``vb_line_i`` per entry.
* Store wake: ``st_wake_o`` with the store buffer entry, after the install or
  upgrade of a line with store targets.

State pipe and fabric port

* Snoops in: ``snp_valid_o``, ``snp_flit_o``, ``snp_stop_i`` (fabric side
  outputs).
* SnpResp out; REQ out for WriteBack, WriteClean and Evict; WbGo and WbStale
  in; DAT out. All valid/stop with the ``gl_pkg`` flit types.

State pipe and tag array

* Shadow read in T0: ``sh_rd_i``, ``sh_rd_set_i``; row on ``sh_rd_row_o`` in
  T1. The state pipe never reads the shadow copy in a cycle in which it writes
  a row.
* T2 writes: ``row_wr_i`` with set and the whole row, written to every copy;
  ``state_wr_i`` with set, way, state and the owing-data flag; ``utag_wr_i``
  with set, way and hash; ``plru_fill_i`` with set and way.
* Victim choice: ``plru_set_i`` gives ``plru_bits_o``; states and owing flags
  of a set through ``coh_state_set_i``.

State pipe and load pipes

* ``notice_mark_o`` of ``gl_coh`` pulses when the state pipe has removed lines.
  It goes to ``gl_mshr`` and not straight to the pipes, because fill answers
  with data from a removed line may still wait in the fill buffer or in an
  answer register.
* A mark covers every live load target, waiting in the fill buffer or held in
  an answer register, whose line had both beats in before the mark's cycle.
  Targets of a line that is still open are left out, because that line is in no
  way and the state pipe sees it in the fill buffer only from the cycle after
  its last beat.
* ``gl_mshr`` passes each mark to the pipes' ``notice_mark_i`` in its own
  cycle. It gives them a second mark in the cycle after the last covered answer
  has been handed to its pipe or killed, and ``notice_hold_o`` is high until
  then. A mark that arrives while answers are covered adds to the same cover.
* ``notice_clear_o`` (per pipe) is high once every response holding data read
  before the latest mark the pipe has seen has transferred. ``gl_coh`` sees each
  pipe's clear gated low by ``notice_hold_o``. Eviction notices queued before a
  mark leave only after a later cycle in which every pipe shows clear.

REQ order in the fabric port
----------------------------

The fabric port holds reads (from the MSHRs) and the state pipe's Evicts,
WriteBacks and WriteCleans in separate queues. Reads go first, except that a
read whose line matches a queued Evict waits until that Evict has been sent,
and the Evicts ahead of it are sent first. The state pipe keeps no REQ queue
of its own: T2 pushes straight into the fabric port's queue, and T0 reserves
a slot against its occupancy (``coh_req_count_o``), so every queued Evict is
in the compare. The state pipe's queue wins when it is full, when a read waits
on one of its Evicts, or after four reads in a row have passed it.
