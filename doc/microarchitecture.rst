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
* The fill answer channel from the MSHRs to a load pipe is the one exception
  to persistence. A shown answer may drop without a transfer in the cycle
  after a kill that covers its id (see `Kill in the MSHRs`_).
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
* S2 replay read after a mispredict: ``s2_req_i[p]``, bank, row;
  ``s2_gnt_o[p]`` in the same cycle; data the next cycle.

Each bank has its own arbiter, described under "Data array priority" in the
store buffer section below.

Load pipe and MSHRs (per pipe ``p``)

* S2 miss: ``miss_valid_i[p]``, ``miss_req_i[p]`` (``gl_miss_req_t``) and the
  same-cycle answer ``miss_res_o[p]`` (``gl_miss_res_e``). The compare covers
  the MSHRs, the pending-miss queue, the fill buffer and the victim buffer.
  When both pipes miss on one line in one cycle, pipe 1 merges into pipe 0's
  entry.
* Fill answers: ``fill_valid_o[p]``, ``fill_rsp_o[p]`` (``gl_fill_rsp_t``),
  ``fill_stop_i[p]``. The pipe aligns the word and writes it into its
  response buffer in the cycle of the transfer. An answer whose id the kill
  of that cycle covers is dropped there.
* Kill: every pipe sees ``ld_kill_valid_i`` and ``ld_kill_i`` in their own
  cycle. The MSHRs act on them one cycle later (see `Kill in the MSHRs`_).
  The S2 miss does not look at the kill, so a load that the kill of the same
  cycle covers is still handed over.

MSHRs and fabric port

* REQ (reads and upgrades): ``req_valid_o``, ``req_flit_o``, ``req_stop_i``.
* DAT in: ``dat_valid_i``, ``dat_flit_i``, ``dat_stop_o``.
* DAT in error report: ``dat_err_valid_i``, ``dat_err_txn_i`` and
  ``dat_err_beat_i``, from ``mshr_dat_err_valid_o``, ``mshr_dat_err_txn_o``
  and ``mshr_dat_err_beat_o`` of ``gl_fab``. A register of the fabric port
  shows every DAT in beat with the error flag in the cycle after the port
  accepted it, with its ``txn`` and beat index. It has no handshake. The
  port accepts a beat only while the link is up, and the register is
  cleared in reset. The beat itself reaches ``dat_valid_i`` no earlier than
  its report (see `Fill errors in the MSHRs`_).
* Comp: ``comp_valid_i``, ``comp_flit_i``, ``comp_stop_o``.
* CompAck: ``ack_valid_o``, ``ack_flit_o``, ``ack_stop_i``.

MSHRs and state pipe

* Install: ``inst_valid_o``, ``inst_o`` (``gl_install_t``), ``inst_stop_i``.
  ``inst_done_i`` with ``inst_done_kind_i`` and ``inst_done_index_i`` when the
  state pipe has written the line's state. A fill buffer entry then frees, and
  an upgrade sends its CompAck.
* Fill buffer view: ``fb_valid_o``, ``fb_line_o``, ``fb_state_o``,
  ``fb_data_o`` (512 bits) and ``fb_utag_o`` per entry. The state pipe changes
  a waiting granted state after a snoop with ``fb_snoop_i``, index and new
  state.
* ``fb_utag_o`` is the micro-tag that the install writes into the way. It is
  the ``utag`` of the miss's first target, kept in the MSHR or queue entry and
  then in the fill buffer line. Targets that join later do not change it. A
  load pipe sends the hash of its virtual page bits, and the state pipe sends
  the hash of PA[27:12] for a permission miss.
* MSHR view: ``mshr_valid_o``, ``mshr_line_o``, ``mshr_upgrade_o`` per entry;
  ``upg_convert_i`` with an index turns an upgrade whose line a snoop removed
  into a read-unique that expects CompData.
* Victim buffer view for the allocation compare: ``vb_valid_i``,
  ``vb_line_i`` per entry.

Permission misses of stores and atomics arrive on ``perm_valid_i`` and
``perm_req_i`` (``gl_miss_req_t``), with the same-cycle answer on
``perm_res_o``. The request's bits choose what a new MSHR sends.

===================================== ============ ================================
``perm_req_i``                        sent on REQ  the MSHR waits for
===================================== ============ ================================
``upgrade`` = 1                       Upgrade      Comp, then the state pipe's
                                                   write of M
``upgrade`` = 0, ``unique_req`` = 1   ReadUnique   CompData, E or M
===================================== ============ ================================

* A permission miss on a line that already has an MSHR, a queued miss or an
  open fill buffer line joins it as a target, whatever that miss asked for. A
  store that joins a ReadShared is granted by its install when the line
  comes in E, and is otherwise handed to an Upgrade in the same pass (chapter
  "State pipe", section "Install grant").
* A load never joins an Upgrade. It gets RETRY until the upgrade is converted.
* A permission miss that needs an Upgrade takes only an MSHR and never waits
  in the pending-miss queue, so the victim choice and the snoop conversion of
  the state pipe always see it. With no MSHR free it gets MissRetry. A queued
  Upgrade was hidden from the victim choice, which could evict its O line; the
  WriteBack then left behind the Upgrade on REQ and the home granted M to a
  line the cache no longer held.
* A free MSHR whose ``txn`` still has a CompAck held for its install in a
  fill buffer line is not allocated, to a load miss, a permission miss or the
  pending-miss queue head, until that CompAck has left. The queue head
  therefore does not take the MSHR at the last beat of a fill that holds its
  CompAck, and waits for another free MSHR. Without the rule an Upgrade
  could reuse the ``txn`` and have its CompAck wait behind the held one. The
  home parks WriteBacks of the upgraded line until that CompAck, and the
  held fill's install may wait for a victim buffer entry that waits for its
  WbGo, so the four waits closed a loop.
* A permission miss refused for lack of room holds load misses off new MSHRs
  and queue entries. They get MissRetry, though they may still join an
  existing miss, until a permission miss takes an MSHR or queue entry, or
  until 64 cycles after the last such refusal. Without the hold, load misses
  retried every cycle took each freed entry and a store could wait for
  thousands of cycles. The 64-cycle limit ends the hold when the refused
  request does not come back, as for an SC whose reservation was lost.
* Comp moves the MSHR to a granted state, and the MSHR offers an
  ``InstUpgrade`` install with grant M. Its CompAck leaves only after
  ``inst_done_i`` for that install, because no buffer holds the grant for a
  snoop to see.
* A snoop that leaves the line I before Comp converts the upgrade through
  ``upg_convert_i``, and the MSHR then waits for CompData. An Upgrade that is
  already shown on REQ keeps its op there, since the home answers an Upgrade
  from a non-holder with CompData. The state pipe raises ``upg_convert_i``
  in T2, in the cycle it pushes the snoop's SnpResp, so the MSHR waits for
  CompData before the SnpResp can leave the fabric port. A CompData beat for
  an MSHR that still waits for Comp is dropped as a protocol error, and the
  MSHR keeps waiting for its Comp. A home that sends that CompData in place
  of the Comp therefore leaves the upgrade and its targets waiting, as for
  any transaction that a faulty home does not finish.

Wakes are one-cycle pulses, registered in the MSHRs.

* ``st_wake_o[entry]`` and ``amo_wake_o`` pulse in the cycle after
  ``inst_done_i`` of the fill or upgrade that holds the target, unless
  ``inst_done_taken_i`` shows that the install has granted the target or
  handed it to an Upgrade.
* ``fb_perm_o`` per fill buffer line and ``inst_o.perm`` for an upgrade name
  the store buffer entry or the atomic unit waiting on the line
  (``gl_perm_tgt_t``). A fill buffer line whose targets include a store or
  the atomic unit at its last beat holds its CompAck until ``inst_done_i``,
  unless the CompData failed.
* CompAcks of one ``txn`` leave in order (chapter "Fabric protocol", section
  "Cache transitions"). When a fill buffer line comes to owe its CompAck (at
  its last beat, or when a read answered by Comp takes the line), it notes
  the other lines on its ``txn`` that still owe one. It offers its own only
  after those have left. An upgrade's CompAck waits while any fill buffer
  line on its ``txn`` owes one, because that fill freed the MSHR before the
  upgrade took it. Since a ``txn`` with a held CompAck is not allocated, a
  held CompAck is always the newest on its ``txn``, and every CompAck that
  another one waits for leaves without waiting for an install. An offered
  CompAck stays offered under a stop, since no older one can appear behind
  it.
* A permission miss marked ``perm_handover_i`` is the Upgrade that the state
  pipe sends for the target of the fill it installs. It is not compared with
  the fill buffer line of the ``inst_done_i`` in that cycle, which frees in
  the next cycle.
* ``st_wake_err_o[entry]`` and ``amo_wake_err_o`` pulse instead when the
  CompData fails. A store entry gets its pulse one cycle after the error
  report that marks its read failing, and the atomic unit two cycles after
  the last beat (see `Fill errors in the MSHRs`_). Nothing is installed for
  that line.

MSHRs and register file

* ``err_fill_o`` with ``err_fill_line_o`` pulses for one cycle after the
  error report that marks a read failing, or after the last beat of a failed
  CompData that no report marked.
* ``err_proto_o`` pulses for one cycle after a DAT in beat or a Comp that no
  MSHR expects has been dropped, after the last beat of a CompData with a
  grant error (once per CompData), and after a Comp taken as a grant error
  (chapter "Fabric protocol", section "Grant checks"). The register file sets
  ``ERR_STATUS.PROTOCOL`` from it.
* The register file keeps the sticky bits and the address, so the MSHRs have
  no clear input.

Inside ``gl_mshr``, ``gl_mshr_entry`` holds the MSHRs and the pending-miss
queue, ``gl_mshr_alloc`` makes the same-cycle allocation decision for every
requester, ``gl_mshr_fill`` holds the fill buffer, and ``gl_mshr_answer`` is
the answer register of one load pipe. The top file keeps the REQ, DAT in,
Comp, install and CompAck handshakes and the wake and error registers.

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
  A target that the registered kill covers in the mark's cycle is not live
  for this purpose (see `Kill in the MSHRs`_).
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

Kill in the MSHRs
-----------------

``gl_mshr`` registers ``ld_kill_valid_i`` and ``ld_kill_i`` in every cycle,
and only this registered kill reaches its target lists and answer registers.
The kill of cycle t is applied in t+1 to the targets that the lists hold at
the start of t+1, which includes every target that merged in t. We moved the
kill out of the cycle because it arrives a third into the cycle, and its path
through the pipe's S2 miss, the allocation and the merges into the fill
buffer failed the large build's clock.

In t+1 the registered kill does three things.

* Every covered load target is marked dead at the end of t+1. This applies
  to the MSHRs, the pending-miss queue, the queue head that takes an MSHR,
  the list handed to a fill buffer line by a first beat or by a read answered
  by Comp, and the fill buffer lines.
* The answers of covered targets are held back. A covered target is not
  picked for an answer register in t+1. An answer register whose answer is
  covered lowers ``fill_valid_o`` in t+1 and loads a new answer in the same
  cycle, which is shown in t+2.
* The notice cover is computed in t+1 without the covered targets and
  without a covered answer register. ``notice_hold_o`` and the second mark
  in t+1 are decided from that cover, so the second mark falls in t+1 when
  nothing else is covered, as it would with a kill applied in t.

In cycle t an answer register may still show a covered answer. A pipe that
takes it in t drops it (see `Channels between units`_), and a stopped one is
withdrawn in t+1. The rule that the testbench and the assertions check is
that ``fill_valid_o`` in t+1 shows no answer whose id the kill of t covers.
A load that reuses such an id cannot be answered that early, so the rule
needs no record of which loads were in flight. Together with the dead marks
this keeps every answer of a covered load off the pipes, and ``ld_rsp_*``
carries the same responses as with a kill applied at once.

Every write of a target slot in t+1 takes precedence over the marks. This
covers a merge, a new MSHR or queue entry, the queue head that moves into an
MSHR, and the list that a first beat or a read answered by Comp writes into a
fill buffer line. A list that moves in t+1 carries the marks computed from its
own registered targets. A merge in t+1 is never covered. A covered load that
is still in the pipe has its live bit cleared at the end of t and sends no
miss in t+1, and a request that reuses a covered id transfers in t+1 at the
earliest and reaches S2 in t+3.

The cases where the kill meets other events work out as follows.

* A target that merges in t into an MSHR, a queue entry or an open fill
  buffer line is in that list in t+1 and is marked there. When the MSHR's
  first beat arrives in t, the merge goes into the handed list, and the fill
  buffer line marks it in t+1.
* A beat that arrives in t makes its targets ready in t+1, and the covered
  ones are not picked.
* An answer register loaded in t was picked without the kill of t, so it is
  hidden and reloaded in t+1.
* A younger kill may cover targets in several fill buffer lines, MSHRs and
  queue entries. Every target has its own compare, so all are marked and held
  back in the same cycle.
* A notice mark in t+1 does not add a covered target to the cover. A target
  that is dead never counts in the cover, whatever mark set it, so a mark and
  a kill in one cycle cannot leave ``notice_hold_o`` high.
* A fill buffer line frees only when no live target is left, and a covered
  target stays live until the end of t+1, so its line cannot free before t+2.
  A line that is already free in t+1 may have marks written into its old
  targets, and a list written into it in t+1 or later replaces them.
* The CompAck hold is decided from store and atomic targets, which no kill
  covers, so the kill does not change it.
* A load killed in the cycle of its S2 miss may allocate an MSHR or a queue
  entry and send a read. It then behaves as a load killed one cycle after
  its miss did before this change. The fill completes and installs the line,
  as the interface chapter, section "Kill", states for any killed miss, and
  the dead target keeps its slot until the line drains. Whether a killed
  load's read is sent therefore depends on the cycle of the kill, like the
  install, eviction and notice that may follow it.

The kill still lowers ``ld_rsp_valid_o`` in its own cycle inside the load
pipes, so the SDC budget of that path does not change.

Fill errors in the MSHRs
------------------------

A CompData beat with the error flag can wait a long time in DAT in before an
MSHR takes it. A first beat waits at the head of the receive buffer until a
fill buffer line is free, and a flagged CompData may sit behind a clean one
that waits there. The MSHRs therefore act on the fabric port's error report
instead of the beat. Cycles below count from the cycle A in which the port
accepts the flagged beat.

* In A+1 the report names the ``txn`` and beat. An MSHR that waits for
  CompData (a read, or a converted upgrade), has not taken that beat and is
  not failing yet is marked failing. A report for any other MSHR is ignored,
  and the beat itself is judged when it reaches the MSHR. The report of a
  second flagged beat (both beats flagged is the usual case) finds the read
  failing and changes nothing, so each read gives its store error wakes and
  its ``err_fill_o`` pulse once.
* In the same cycle the store targets of the read, wherever its list is
  (the MSHR, or its open fill buffer line after the first beat), and a store
  merging in A+1, get their error wake. It leaves ``st_wake_err_o`` in A+2.
  The store buffer registers it and drops the entries in A+3, so a store
  that transfers in A+3 or later takes a new entry.
* From A+2 the failing MSHR and its open fill buffer line take no target.
  Loads get MissRetry, and so do permission misses, which the store buffer
  and the atomic unit ask again later. A load handed over in A+1 still joins
  and gets ERROR.
* ``err_fill_o`` pulses in A+2 with the line.
* The load and atomic targets are answered when the last beat is taken, as
  for any failed CompData. A failing read fails at its last beat whatever
  the flags of the beats it takes, its store targets are not woken a second
  time, and its CompAck is not held.
* A Comp is taken as a grant error only while the MSHR has taken no beat of
  its CompData and is not failing, and a report in the Comp's own cycle
  counts. A Comp for a failing read is dropped as a protocol error. A clean
  beat that still waits in the fabric port's receive buffer does not count,
  so a Comp behind it is taken as a grant error and the beats arrive late
  (chapter "Fabric protocol", section "Grant checks").

The bounds that the interface chapter gives in section "Committed stores"
follow from these cycles, with the flag on the last beat only as the worst
case.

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

Store buffer
------------

``gl_st_buf`` holds committed stores in entries of one line each: the line
address (PA[55:6]), 64 data bytes and a 64-bit byte mask. The large build has
16 entries and the small build 8. We keep an age matrix over the entries and,
for each entry, the set of older entries of its line that are still present.
The store buffer's ports carry their own names. ``res_valid_i``, ``res_i``
and ``inst_room_o`` connect to ``st_res_valid_o``, ``st_res_o`` and
``st_inst_room_i`` of the state pipe, ``wake_i`` and ``wake_err_i`` to
``st_wake_o`` and ``st_wake_err_o`` of the MSHRs, and ``lock_valid_o`` to
the low slots of the state pipe's ``lock_valid_i``.

Coalescing
~~~~~~~~~~

* A store merges into the open entry of its line. An entry is open from its
  allocation until the cycle in which it takes its StGrant or its error wake
  from the registers below, so a line has at most one open entry. A store
  that arrives in that cycle takes a new entry instead.
* The state pipe's results (``res_i``) and the MSHR wakes (``wake_i``,
  ``wake_err_i``) are registered as they arrive, and an entry takes them in
  the next cycle. The StWait or StRetry of a permission miss comes late in
  its cycle from the MSHR allocation, and the register keeps that path out
  of the entry masks.
* A wake or error wake acts only on an entry that waits on an MSHR, from the
  cycle its StWait sits in the result register. One for any other entry is
  ignored, so a stray pulse cannot drop a store that has since taken the
  entry. An assertion checks that no such pulse arrives.
* A store in the cycle its line's StGrant arrives on ``res_i`` still merges
  and is written under the grant's lock. Likewise a store in the cycle
  ``wake_err_i`` arrives for its entry still merges, and it is dropped with
  the entry in the next cycle.
* A store with no open entry takes the lowest free entry. ``st_stop_o`` is
  high while no entry is free, while ``hold_i`` is high and during reset. It
  does not look at the store's line, so a store that could merge still waits
  while the buffer is full.
* A store with a misaligned mask is accepted and dropped. ``err_misaligned_o``
  pulses in the next cycle with the word address.
* ``empty_o`` is registered. It is low from the cycle after a store transfers
  (a misaligned one included) until every entry is free again.

Drain
~~~~~

An entry asks the state pipe for write permission when it is open, has no op
outstanding, is not waiting on an MSHR, is not backing off, and no older entry
of its line is present. Among the entries that may ask, the oldest by the age
matrix is loaded into the op register, which holds it until it transfers.
Lines therefore drain in any order, and the entries of one line oldest first.

Each op reserves one of the two lock slots from the cycle it is loaded until
its entry takes the result, and keeps it through the write when the result
is StGrant. An install grant holds a slot from the cycle it sits in the
result register. The reserved count is the sum of these:

* ops loaded whose result has not been taken yet, including one whose
  result sits in the result register,
* filled slots, from the cycle after the grant was taken until the write
  has landed,
* an install grant (StGrant with ``install`` set) in the result register.

An op is loaded only while fewer than two slots are reserved. While any
entry waits on an MSHR, an op is loaded only while none is, so one slot
stays for the install grant of that entry. An entry counts as waiting from
the cycle its StWait sits in the result register. ``inst_room_o`` is high
while fewer than two slots are reserved, and the state pipe then may grant a
waiting entry from the install of its miss. A grant always finds a free slot
this way, and at most two ops are outstanding.

============ ==============================================================
Result       What the entry does
============ ==============================================================
``StGrant``  Closes when it takes the result, shows its lock from then on,
             and queues for the read-modify-write in its slot from the
             next cycle.
``StWait``   Waits for an StGrant with ``install`` set, which it takes as
             above, or for its ``wake_i`` pulse and then asks again.
             ``wake_err_i`` drops it in the next cycle, together with every
             store merged up to the cycle of the pulse, and ``err_lost_o``
             pulses with its line in the cycle after the drop.
``StRetry``  Asks again after a back-off of 4 cycles.
============ ==============================================================

Read-modify-write and lock
~~~~~~~~~~~~~~~~~~~~~~~~~~

The lock slots are served in grant order, and only the oldest uses the bank
port. It first reads the words whose mask is partial (some but not all 8
bytes), then writes every word with any mask byte, both at row
``{set, way}`` through the line-wide store port. A word with a full mask is
not read, so an entry with only full words writes two cycles after its
StGrant result.

The store port outranks every other requester at the banks, so the read and
the write are granted in the first cycle they ask for. The write follows in
the cycle after the read grant and merges the read data straight from the
banks, so no copy of it is kept. The slots fill in grant order at a tail
pointer.

* Every result on ``res_i`` writes its line, way and entry into a slot, a
  cycle before its kind is known. It takes the tail slot, or the slot after
  it when the result register holds an StGrant (of an op or an install),
  because that grant takes the tail slot in the same cycle. A result
  therefore never overwrites the line of a grant that is still in the
  register.
* The tail pointer moves at the end of every cycle in which the result
  register holds an StGrant.
* The lock is shown from the cycle the StGrant sits in the result register
  and drops in the cycle after the write is granted. In its first cycle
  ``lock_valid_o`` comes from the result register and ``lock_line_o`` and
  ``lock_way_o`` from the slot flops written in the cycle before. After that
  the slot shows it.

How long a lock lasts is given in the chapter "State pipe", section "Line
locks". The entry still answers lookups for two more cycles and is free in
the third.

Forwarding
~~~~~~~~~~

Each load pipe has its own lookup. It compares PA[55:6] with every present
entry and picks, for each byte of the addressed word, the youngest entry that
holds the byte. Only entries of one line can match, so the age matrix orders
them. The pipe registers the result in S2. An entry that has landed still
matches for two cycles, which covers a load that read the bank just before the
write.

Data array priority
~~~~~~~~~~~~~~~~~~~

Each bank has its own arbiter. The ranks of its requesters and the longest
wait of each are given in the chapter "State pipe", section "Line locks",
because the locked store and atomic accesses rank first and set the lock
bound. A line port, replay or S1 read refused 3 times in a row is raised
above the plain ranks, so none of them can be kept out for long. The store
port and the line port take all their selected banks or none. Their read
data is on ``st_rdata_o`` and ``coh_rdata_o`` (all eight banks) in the cycle
after the grant.

Atomic unit
-----------

``gl_amo`` takes one atomic at a time from the core's atomic channel and
answers it through one response register, so responses leave in request
order. ``amo_req_stop_o`` is a register that rises in the cycle after a
request transfers and falls in the cycle after its response transfers.
``gl_amo_alu`` holds the read-modify-write datapath and ``gl_amo_flush`` the
flush-all walker.

Sequence
~~~~~~~~

Every request goes through these steps. A request with op 14 or 15, or a
misaligned LR, SC or AMO, is answered ERROR after step 1 and has no effect.
An SC whose line does not hold the reservation clears the reservation when
the request transfers and is answered 1 after step 1.

#. The store buffer is held (``hold_i`` of ``gl_st_buf``) from the cycle after
   the request transfers until the response is loaded. The unit waits for
   ``empty_o``, which already counts a store that transferred in the
   request's own cycle.
#. The op is offered to the state pipe and kept up until it transfers. LR, SC
   and the AMOs send ``AmoOpUnique`` (``write`` set for SC and the AMOs), CBO
   clean sends ``AmoOpClean``, and CBO flush and inval send ``AmoOpFlush``.
   ``sc`` is set on an SC while the hold window of its reservation is open.
#. The result is acted on as the table below says.
#. A granted op locks its line, reads the word and, except for an LR, writes
   the merged word back. The response is loaded when the write is granted
   (for an LR when the loaded value is ready).

=============== ================================================================
Result          What the unit does
=============== ================================================================
``AmoResGrant`` Takes the way and starts the locked access. An SC whose
                reservation has gone by now answers 1, takes no lock and
                writes nothing.
``AmoResWait``  Waits for an AmoResGrant with ``install`` set, which it
                takes as above, or for ``amo_wake`` and then offers the op
                again. ``amo_wake_err`` answers ERROR.
``AmoResRetry`` Offers the op again after 3 cycles.
``AmoResDone``  CBO: answers 0.
``AmoResWb``    CBO: answers 0 after the ``amo_wb_done`` pulse.
``AmoResFail``  SC: answers 1.
=============== ================================================================

Before an SC is offered again, its reservation is checked once more, and a
lost reservation answers 1 without sending the op.

Locked access
~~~~~~~~~~~~~

The word is read through the data array's atomic port at bank PA[5:3] and row
``{set, way}``. The pipeline is arranged so that the 64-bit add and compare
stand alone between registers.

===== ====================================================================
Cycle Work
===== ====================================================================
g     ``AmoResGrant`` arrives
g+1   lock shown, bank read requested and granted
g+2   bank word registered, operands aligned on the way in
g+3   64-bit add and compare, registered
g+4   result select and merge, bank write requested and granted
===== ====================================================================

The atomic port ranks below the store port only, and the two never ask
together, so neither access waits. An SC with a D width skips the read and
writes in g+1. A W op keeps its
operands in the half of the word given by PA[2]: in the upper half they are
placed over 32 zero bits, and in the lower half they are sign-extended, or
zero-extended for ``AmoMinu`` and ``AmoMaxu``. The 64-bit add and compare then
give the 32-bit result and order, the other half of the word is written back
unchanged, and the old value is returned sign-extended.

Lock slots and reservation
~~~~~~~~~~~~~~~~~~~~~~~~~~

The unit drives the two lock slots after the store buffer's.

============== ===================== ============================================
Slot           Shown                 Line, way
============== ===================== ============================================
NumStLocks+0   from g+1 until the    the op's line, the granted way
               write is granted (LR:
               until the read is)
NumStLocks+1   ``LR_HOLD`` cycles     the reservation's line and way
               from the cycle after
               the LR's grant
============== ===================== ============================================

The reservation is one line and the way of its LR. It is set at the LR's
grant and cleared by ``touch_valid_o`` of ``gl_coh`` on its line, by the
transfer of another LR, by the end of any SC, by the transfer of a CBO on its
line, by the flush-all start pulse and by reset. The hold window closes
whenever the reservation clears, so it closes in the cycle in which a
successful SC's lock is first shown.

Flush-all
---------

The walker starts on ``flush_start_o`` of ``gl_amo_regs`` (cycle t+1 for a
FLUSH write that transfers in cycle t) and drives ``flush_busy_i`` from its
own state. From t+2 the store channel and the atomic channel are stopped and
the load pipes' ``hold_i`` is high. Each load pipe registers its hold, so its
request channel stops in t+3. An atomic already taken runs to its end.

The walk starts when all of these hold, checked from t+4:

* ``empty_o`` of the store buffer,
* ``idle_o`` of every load pipe, which is low while a load is in the request
  buffer, S2, S3 or the response buffer,
* ``busy_o`` of ``gl_mshr`` low (MSHRs, pending-miss queue, fill buffer),
* the atomic unit without an open op.

The walk sends one ``AmoOpWalk`` at a time in the order way 0 of sets 0 to
63, then way 1, and so on, and the next op waits for the result of the last.
The state pipe holds one op of the atomic unit at a time, so a walk takes
about four cycles a way, 4,096 cycles in the large build. An
``AmoResRetry`` sends the same way again after 3 cycles. A walk op on a way
that is already I changes nothing. After the last result the walker waits
for ``vb_busy_o`` of ``gl_coh`` to fall and then clears its busy flag, which
opens the channels again. Snoops are served throughout.
