State pipe
==========

The state pipe in ``gl_coh`` is the only writer of tag rows and line state.
It takes one operation a cycle through three stages. T0 admits the operation
and reads the shadow tag row, T1 compares and decides, and T2 writes the tag
array and queues bank accesses and messages. Nothing after T0 ever stops the
pipe, because an operation enters only when every queue slot and buffer line
it may need downstream is reserved. The load pipes read tags and state but
never write them, so every race between a load and a change of state is
settled by the cycle in which T2 writes.

Each stage has its own module, and ``gl_coh`` holds them together with the
buffers, the RSP queue and the notice queue.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Contents
   * - ``gl_coh_admit``
     - T0: source arbitration, replay register, snoop wait slots, RSP and REQ
       reservations, shadow tag read
   * - ``gl_coh_decide``
     - T1: the T1 register, the compares of ``gl_coh_lookup`` and the
       decision tables below
   * - ``gl_coh_maint``
     - T1 decisions of the atomic ops (LR, SC, AMO, CBOs, walk steps) and of
       the WbGo pass
   * - ``gl_coh_write``
     - T2: the T2 register, tag, state and micro-tag writes, messages, store
       results and permission misses
   * - ``gl_coh_track``
     - install passes of the fill buffer lines, owed data slots and their
       read-out order
   * - ``gl_coh_buf``
     - victim buffer, snoop data buffer, bank queue, DAT out
   * - ``gl_coh_notice``
     - eviction notice queue
   * - ``gl_coh_result``
     - end of an atomic writeback (``amo_wb_done_o``), result checks

Operations
----------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Operation
     - Source and purpose
   * - snoop
     - SNP in from the fabric port, or a snoop wait slot
   * - first install pass
     - a fill buffer line offered on the install channel (``gl_install_t``
       kind ``InstFill``). It picks the victim, writes the victim's state to
       I and the new tag, and queues the fill write.
   * - second install pass
     - a fill buffer line whose data has landed in the banks. It writes the
       granted state, grants the line's waiting store entry or atomic (see
       Install grant) and signals ``inst_done_o``.
   * - upgrade
     - a granted Upgrade on the install channel (kind ``InstUpgrade``). It
       writes M, grants the waiting store entry or atomic and signals
       ``inst_done_o``, after which the MSHR sends CompAck.
   * - owed read-out
     - a way or fill buffer line that owes snoop data, once a snoop data
       buffer line is free
   * - store permission
     - a store buffer entry asking to write its line (``st_op_i``). It is
       answered on ``st_res_o`` and may send a permission miss to the MSHRs.
   * - atomic op
     - an op of the atomic unit (``amo_op_i``): an LR, SC or AMO asking for
       its line in E or M (``AmoOpUnique``), a CBO clean (``AmoOpClean``), a
       CBO flush or inval (``AmoOpFlush``), or one way of one set for the
       flush-all walk (``AmoOpWalk``). It is answered on ``amo_res_o`` and
       may send a permission miss with a ``TgtAmo`` target.
   * - WbGo pass
     - a WriteClean entry of the victim buffer that has taken WbGo. It reads
       the pinned way into the entry and writes M to E or O to S.

The line locks and LR hold windows of the store buffer and the atomic unit
reach ``gl_coh`` as inputs (``lock_valid_i``, ``lock_line_i``,
``lock_way_i``), one entry per locked or held line. Slots
``[NumStLocks-1:0]`` belong to the store buffer. Slot ``NumStLocks`` is the
atomic unit's read-modify-write lock and slot ``NumStLocks+1`` its LR hold
window.

T0: admission
-------------

T0 admits nothing in a cycle when T1 sends an operation back. In a cycle
when T2 writes a tag row, the shadow copy's one port is taken, so only a
second install pass, which reads no row, can be admitted. Otherwise the first
source in this list that can go is admitted.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Source
     - Reserved at admission
   * - replay register
     - kept from the first admission
   * - woken snoop (wait slot)
     - kept from the first admission
   * - owed read-out, oldest owed line first
     - a snoop data buffer line
   * - SNP in
     - an RSP slot
   * - second install pass
     - nothing, or a store lock slot when it grants a store entry
   * - install channel
     - a victim buffer line and a REQ slot (also taken by an upgrade), and
       a store lock slot for an upgrade that grants a store entry
   * - first pass that found no victim before
     - a victim buffer line and a REQ slot
   * - WbGo pass
     - nothing
   * - store buffer op
     - nothing, and only while ``snp_wait_o`` is low
   * - atomic op
     - a victim buffer line and a REQ slot for a CBO or walk step, nothing
       for an LR, SC or AMO. Only while ``snp_wait_o`` is low, unless
       ``sc`` is set

A notice slot is never reserved, because a full notice queue folds into one
``all_lines`` notice. The bank queue has an entry for every fill buffer,
victim buffer and snoop data buffer line, so it never fills either.

Three exceptions to this order keep installs, writebacks and stores moving.

* A second pass that was refused in one cycle goes ahead of a new install in
  the next. A new install goes ahead of a waiting second pass for one cycle,
  so the second pass tends to take the row-write cycle that follows.
* Installs get a turn. A counter (``inst_passed_q``) counts the new snoops
  admitted while an install could have gone, that is a second pass, or a
  first pass or upgrade with a free victim buffer line and REQ slot. Once it
  reaches ``InstPassLimit`` (8), SNP in is stopped while an install can go,
  and the install is admitted ahead of it. The counter clears when an
  install is admitted or none waits. Woken snoops and the replay register
  still go first.
* The lowest sources, the WbGo pass, the store op and the atomic op, get a
  turn too. A second counter (``low_passed_q``) counts the new snoops and
  installs admitted while one of them could go, that is a WbGo pass, a store
  op with no snoop waiting in a slot, or an atomic op that may pass the wait
  slots and has its reservations. Once it reaches ``LowPassLimit`` (8), new
  snoops and installs stand back, and the first of the lowest sources in
  the order above is admitted in the next cycle that the replay register, a
  woken snoop, an owed read-out and a row write leave open. A second pass
  may still take a row-write cycle, where none of them could go. The
  counter clears when one of them is admitted or none waits.

The install turn exists because a same-set operation costs three cycles. An
operation admitted right behind one on the same set is sent back from T1 and
admitted again. Snoops to one set every two cycles therefore kept SNP in
valid in every open T0 cycle, and with snoops first no install was ever
admitted, so the fill buffer stayed full and DAT in credits stopped.

The limit trades install progress against the snoop rate one set can take.
A turn after every snoop halved that rate to one snoop in six cycles, below
the one in four that a same-set miss stream with missing snoops sends, so
the home's snoop ids ran out. With 8 the set takes 8 snoops in 27 cycles
(0.30 a cycle) while installs wait, and an install waits for at most 8 new
snoops plus the woken snoops and replays between them. In the snoop flood
the longest snoop answer is 20 cycles against the bound of 32. The unit test
``coh_snoop_flood`` keeps SNP in valid in every cycle on the set of one
waiting install per fill buffer line. Without the turn none of the six in
the large build is done after 2000 cycles.

The lowest sources need their own turn for the same reason. Snoops to one
set every two cycles filled every open T0 cycle, so no store op was admitted
in 5000 cycles while every snoop was still answered within 20 cycles. With
the turn, the longest
wait of a store op in the store snoop flood tests is under 50 cycles. A turn
costs one T0 cycle in nine, plus a return to T0 when the next snoop is on the
same set, so the longest snoop answer in the same-set store tests rises from
20 to 26 cycles, still below the bound of 32.

The WbGo pass ranks first among the lowest sources. It sends data that the
fabric already waits for, because the
home keeps the line busy from WbGo until the WbData, and it needs no
reservation, since the bank queue has an entry for every victim buffer line.
It ranks above the store and atomic ops, which open new work on lines and
can wait, and it shares their turn so that snoops cannot keep it out.

The store buffer and the atomic unit never compete in practice, because the
unit sends nothing until the store buffer is empty and holds it there.

Owed data
---------

A snoop whose data finds no free snoop data buffer line in T1 is answered at
once and leaves its data where it is, in its way (with the owing flag) or in
its fill buffer line. The owed read-out later copies the data into a snoop
data buffer line, from the banks for a way and straight from the line for a
fill buffer line, and DAT out sends it as SnpData.

Every snoop id has an owed data slot of its own, 64 in all, indexed by
``snp_id``. The T2 that leaves a snoop's data behind writes the slot with
the place of the data (set and way, or the fill buffer line), and the T2 of
the read-out frees it. The home has at most one snoop open per id
(obligation H6 in the chapter "Fabric protocol"), so every snoop finds its
slot free and reserves nothing for its data at T0. SNP in therefore waits at
T0 only for an RSP slot, however many owed lines wait behind a stopped DAT
out. A snoop that arrives with the id of a slot still in use is a protocol
error, which T1 drops (see "T1: compare and decide").

Owed data must reach the home in bounded time, because the home keeps the
line busy until it arrives. Three rules give the bound.

* Owed lines are read out oldest first, in the order of the T2 cycles that
  left them owed. T2 pushes the snoop id into a FIFO of 64 ids as it writes
  the slot, and the read-out takes the id at the head, which leaves the FIFO
  when the read-out is admitted. A read-out is never sent back to waiting,
  and one that goes back to T0 waits in the replay register, so the next
  read-out can go as soon as another snoop data buffer line is free.
* While an owed line waits for its read-out, a snoop in T1 takes no snoop
  data buffer line, and its data is owed too. A newer snoop therefore never
  takes the line that an older one waits for.
* The owed read-out ranks at T0 right below the woken snoops, above SNP in
  and the installs, in every cycle in which a snoop data buffer line is
  free. It needs no other reservation.

DAT out takes the snoop data buffer lines ahead of the victim buffer, and
sends the two beats of a line with no beat of another line between them.

The bound is stated for an owed line from the T2 cycle that left it owed to
the cycle in which its second beat leaves DAT out. The wait is at most
``OwedBound`` cycles plus the stalls in that interval. A stall is a cycle in
which the line port asks and is refused, or in which DAT out holds a beat
that is stopped. Each stall holds back the read-out queue or DAT out by one
cycle and adds nothing else, because neither takes work from a newer owed
line while it waits.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Term
     - Large build
     - Small build
   * - line port grants queued ahead of a read, ``2 NumFillBuf + NumVictBuf + NumSnpDataBuf - 1``
     - 17
     - 7
   * - one occupancy of a snoop data buffer line, ``Occupy``
     - 31
     - 21
   * - from a free snoop data buffer line to the next read-out, ``Gap``
     - 17
     - 17
   * - read-outs each snoop data buffer line takes ahead of the line,
       ``Rounds`` = 64 / ``NumSnpDataBuf``, rounded up
     - 32
     - 32
   * - ``OwedBound`` = (``Rounds`` + 1) ``Occupy`` + ``Rounds`` ``Gap``
     - 1,567
     - 1,237

We reason as follows.

* While owed lines wait, each snoop data buffer line takes a read-out at
  least once per ``Occupy`` + ``Gap``. A line that is busy when an owed line
  appears frees within one ``Occupy``, and a free line takes the next
  read-out within one ``Gap``. The ``NumSnpDataBuf`` lines together have
  therefore admitted ``Rounds`` x ``NumSnpDataBuf`` read-outs within
  ``Rounds`` (``Occupy`` + ``Gap``) cycles.
* An owed line has at most 63 older owed lines, one for each other snoop
  id, and no other snoop takes a snoop data buffer line while it waits. Its
  read-out is therefore at most the 64th admitted from the cycle it became
  owed, and its last beat leaves one ``Occupy`` after that.
* ``Occupy`` runs from the read-out's admission to the last beat on DAT
  out. T0 to T2 takes 2 cycles, or 4 with one return through the replay
  register (a second return cannot happen, since T0 admits nothing in the
  cycle of the first). The bank read waits behind at most the queue entries
  ahead of it, each fill taking two grants (victim read and fill write), and
  then takes 3 cycles to its grant, the read data and the full buffer line.
  DAT out then finishes the other snoop data buffer line (2 beats) and a
  started line's second beat, its output buffer drains (2), and the two
  beats leave. That is ``2 NumFillBuf + NumVictBuf + NumSnpDataBuf + 13``.
  A fill buffer line is copied in T2 and needs none of the bank terms.
* ``Gap`` runs from the cycle in which a snoop data buffer line becomes free
  to the read-out's admission. No new snoop is admitted in between, because
  the read-out ranks above SNP in. The replay register, the woken snoops and
  the row writes of the two operations already in T1 and T2 can go first.
  Each of the ``NumLocks`` (4) woken snoops takes a T0 cycle and may cost a
  row-write cycle and a return, and each operation in T1 or T2 may cost two
  cycles, so ``Gap`` is at most ``3 NumLocks + 5``.

The read-out ranks above SNP in only while a snoop data buffer line is free,
that is at most once per line that DAT out sends, so it takes at most every
second T0 cycle from snoops while DAT out is open, and none while DAT out
stops. Snoop answers, which must meet the 32-cycle bound with DAT out held,
do not depend on it. The line port ranks below the core's accesses to the
banks, whose ranks and waits are given in the section "Line locks", so the
core's traffic adds stalls. DAT out stops only while the home withholds
credit.

The concurrent assertion ``a_owed_bound`` in ``gl_coh`` counts, per snoop
id, the cycles since the line became owed that are not stalls, and fires
when a line has not left after ``OwedBound`` of them. The unit tests
``coh_owed_bound`` and ``coh_small_owed_bound`` offer a SnpShared to a line
in O or M in every cycle. In the first part DAT out and the line port are
always open, and each line is measured from the snoop's entry into the
testbench's SNP queue to its last SnpData beat. In the second part the
testbench refuses the line port for a partial-word store (a read and, three
cycles later, a write) to a random bank every 20 cycles and stops DAT out in
30% of the cycles at random. Each owed line is then measured from the state
write that left it owed, less the stalls that the testbench counts at the
ports. In ``make test`` 1,187 of the 1,189 lines of the first part were left
owed, and the longest wait was 167 cycles in both builds. No snoop waits at
T0 for owed data, so the flood keeps nearly all 48 lines owed at once, and
DAT out drains them at one line every two cycles.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Second part (``coh_owed_bound``, ``coh_small_owed_bound``)
     - Large build
     - Small build
   * - lines left owed
     - 1,106
     - 1,107
   * - line port refusals, stopped DAT out beats
     - 109, 970
     - 121, 950
   * - longest from the owing write to the last beat, cycles
     - 195
     - 193
   * - the same without the stalls, cycles (bound 1,567 / 1,237)
     - 148
     - 146

The unit tests ``coh_many_owed_lines`` and ``coh_small_many_owed_lines``
stop DAT out, REQ and the notice channel and send a snoop every four cycles
to a dirty line for each of the 64 snoop ids, the last ``NumFillBuf`` of
them in held fill buffer lines. Every SnpResp leaves 3 cycles after its snoop
arrives, 55 ways (59 in the small build) are left owing, and once DAT out
opens every SnpData leaves once with its own id and data.

T1: compare and decide
----------------------

T1 compares the shadow row read in T0 with the line's tag, reads the states
and owing flags of the set, and compares the fill buffer, the victim buffer
and the MSHRs. A way hits in any state but I. If T2 holds an operation on the
same set, the T1 operation goes back to T0 through the replay register and
reads the row again.

A snoop is answered from the first place that holds the line, in this order:
a way, the fill buffer (its granted state, unless a snoop already left it in
I), the victim buffer (unless already stale).

.. list-table::
   :header-rows: 1
   :widths: 25 25 25 25

   * - Line found in
     - SnpShared
     - SnpUnique
     - SnpInvalid
   * - M
     - O, data
     - I, data
     - I
   * - O
     - O, data
     - I, data
     - I
   * - E
     - S
     - I
     - I
   * - S
     - S
     - I
     - I
   * - nowhere
     - I
     - I
     - I
   * - victim buffer
     - I, data
     - I, data
     - I

* A snoop on an owing line, or with the id of an owed data slot in use, is
  a protocol error of the home (chapter "Fabric protocol", section "Cache
  transitions"). The line is owing when a way whose tag matches has its
  owing flag set, in any state, or when a fill buffer line of the line owes
  snoop data. The id check also sees the slot that T2 writes in the same
  cycle. Of two snoops with one id, the one that reaches T1 second is
  dropped, even if it arrived first and waited in a wait slot. T1 drops such
  a snoop ahead of the lock check: it reaches no T2,
  gets no SnpResp and no data, gives its RSP slot back and raises
  ``err_proto_o`` in the next cycle. The unit test
  ``coh_owing_snoop_dropped`` (and ``coh_small_owing_snoop_dropped``) sends
  each of these snoops while the first snoop's data is still owed.
* A snoop whose line is locked or held moves to a wait slot and is woken
  when the line is free. While any snoop waits, ``snp_wait_o`` is high and
  T0 admits no store or atomic op, except an SC with a valid reservation on
  its held line. An install grant (section Install grant) still locks its
  line.
* Data goes to a free snoop data buffer line. With none free, or while an
  owed line waits for its read-out (section "Owed data"), the data stays
  where it is: the way is written with the owing flag, or the fill buffer
  line keeps it. The snoop is answered at once either way.
* A snoop that leaves a way in I while an MSHR holds an Upgrade for the line
  converts that MSHR to a read for a unique copy (``upg_convert_o``).
* A victim buffer hit marks the entry stale, and the victim buffer line then
  sends the SnpData itself.

A first install pass decides as follows.

#. If its fill buffer line owes snoop data, the pass goes back to waiting
   and releases its reservations. The line is not offered again until its
   owed read-out has copied the data out, so a pass retried in every open
   cycle cannot hold up the read-out.
#. If a snoop has left the granted state in I, nothing is installed and the
   pass only signals ``inst_done_o``.
#. Otherwise an invalid way is taken first (state I, not owing, not being
   filled by another install). Failing that, the tree pseudo-LRU walk takes a
   way that is not locked, not owing, not being filled, not pinned by a
   WriteClean, and not in S or O while an MSHR of the same set holds an
   Upgrade. The set compare is cheaper than a tag compare per MSHR and way,
   and it only ever skips more ways.
#. With no such way, the pass goes back to waiting.

A second pass whose fill buffer line owes snoop data goes back to waiting
too. A snoop can leave owed data in the line after the pass was admitted,
and the line must keep it until it has been copied out.

A store op takes the first row of this table that matches. A way is owing
when its tag matches and its owing flag is set, whatever its state.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Line found
     - Decision
   * - locked or held (``lock_*_i``)
     - StRetry
   * - in a way in E or M, not owing
     - StGrant with the way, and T2 writes M if the state was E
   * - in a way in O pinned by a WriteClean
     - StRetry
   * - in a way in S or O, not owing
     - permission miss with ``upgrade`` = 1
   * - in an owing way, in the fill buffer (any state) or in the victim
       buffer (stale entries too)
     - StRetry
   * - nowhere
     - permission miss with ``upgrade`` = 0

A permission miss always has ``unique_req`` = 1 and one target of kind
``TgtStore`` whose ``id`` is the store buffer entry. Its ``utag`` is hashed
from PA[27:12], because stores carry no virtual address. The MSHRs answer it
in the same cycle on ``perm_res_i``, and T2 turns the answer into the result.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - ``perm_res_i``
     - Result
   * - MissAlloc, MissMerge, MissQueue
     - StWait (the entry is now a target of an MSHR, and the install of the
       miss grants it)
   * - MissRetry
     - StRetry

An atomic op ignores the atomic unit's own lock slots, but not those of the
store buffer. An LR, SC or AMO takes the first rule that matches.

#. Line locked by a store buffer slot: AmoResRetry.
#. Line in a way in E or M, not owing: AmoResGrant with the way. T2 writes
   M when ``write`` is set and the line was in E.
#. ``sc`` set: AmoResFail, and nothing is sent.
#. Line owing data, in the fill buffer or the victim buffer, or in O and
   pinned by a WriteClean: AmoResRetry.
#. Line in S or O, or absent: a permission miss with ``unique_req`` = 1 and
   ``upgrade`` set for S or O, whose target has kind ``TgtAmo``. The MSHR
   answer gives AmoResWait, or AmoResRetry for MissRetry.

A CBO clean or flush takes the first rule that matches.

#. Line locked by a store buffer slot, owing data, pinned, in the fill
   buffer or the victim buffer, or with an MSHR open for it: AmoResRetry.
#. Clean of a line in M or O: the reserved victim buffer line becomes a
   WriteClean entry that pins the way, WriteClean goes on REQ, AmoResWb.
#. Flush of a line in M or O: the line leaves as a dirty victim does, with
   WriteBack and notice cause ``EvnMaint``, AmoResWb.
#. Flush of a line in E or S: Evict, state I, notice ``EvnMaint``,
   AmoResDone.
#. Otherwise (clean of E or S, or an absent line): AmoResDone, nothing sent.

A walk step names a set in ``line[SetW-1:0]`` and a way. A way locked by a
store buffer slot, owing data or pinned gets AmoResRetry. Otherwise a way in
I gets AmoResDone, and a valid line leaves as under a flush, but the result
is always AmoResDone. The walker waits for the victim buffer to empty at
the end.

A WbGo pass goes back to waiting while its line is locked or held by any
slot, or its way owes data. A locked write may still land in the way, and
the owing flag must survive the state write.

WriteClean entries hold no data until WbGo, and they pin their way, so the
way is never a victim and CBOs and walk steps retry on it. A snoop is
answered from the way as usual. SnpShared turns a pinned M into O, and WbGo
then turns O into S. A snoop that leaves the line I makes the entry stale,
and the entry frees at WbStale without sending data.

Install grant
-------------

A store buffer entry or an atomic that got StWait or AmoResWait is a target
of an MSHR. The install of that miss grants it in the same pass, so the
operation writes under its lock before any later snoop on the line is
decided, and it never asks the state pipe again. A woken operation that had
to ask again could lose the line to a snoop between the install and its own
T1, and under contention that repeated without end.

The MSHRs show the waiting target of every fill buffer line on ``fb_perm_o``
and that of an upgrade in ``inst_o.perm`` (``gl_perm_tgt_t``: ``valid``,
``amo``, and the store buffer ``entry``). A line has at most one such target.
A store buffer entry asks only when no older entry of its line is present, a
line has at most one open entry, and the atomic unit sends nothing while the
store buffer holds an entry. The waiting entry is therefore the oldest and
only entry of its line, and no other entry of the line has to be dealt with.
Stores to the line that arrive after the grant result take a new entry, as
after any StGrant.

T1 of the pass decides from the state that it reads, which for a second pass
is the fill buffer line's state (``fb_state_i``) and not the CompData's grant.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Pass
     - Decision for the target
   * - second pass, state E or M
     - granted, with the fill's way. T2 writes M for a store or for an
       atomic with ``write`` set, otherwise the state read.
   * - second pass, state S or O
     - handed to an Upgrade. T2 writes the state read and sends a
       permission miss for the target with ``upgrade`` = 1. With
       MissAlloc or MissMerge the target waits on that Upgrade, whose
       install grants it. With MissRetry the target is woken.
   * - second pass, state I
     - woken
   * - first pass that installs nothing (state I)
     - woken
   * - upgrade
     - granted, with the way that holds the line. T2 writes M.

A store entry gets StGrant with ``install`` set on ``st_res_o``, and the
atomic unit gets AmoResGrant with ``install`` set on ``amo_res_o``, in the T2
cycle of the pass and never in the same cycle as another result.
``inst_done_taken_o`` is raised with ``inst_done_o`` when the target was
granted or handed to an Upgrade, and the MSHRs then send it no wake. The
line is locked as after any grant: the lock is shown from the cycle after
T2, and in the T2 cycle itself any operation on the set in T1 goes back to
T0. The state pipe keeps the ``write`` bit of the atomic op that got
AmoResWait, since the MSHR target does not carry it.

The Upgrade of a second pass is marked with ``perm_handover_o``. The MSHRs
compare it like any permission miss, except that the fill buffer line of the
pass itself is left out of the compare in that cycle. That line frees in the next cycle and would otherwise
refuse the miss (a fill buffer line that has all its beats takes no new
target). The Upgrade is sent on REQ while the fill's CompAck may still wait,
and the home takes it once the read has its CompAck (H3 in the chapter
"Fabric protocol").

Lock slots. The atomic unit's read-modify-write slot is always free while it
waits on an MSHR, so an atomic needs no reservation. A store entry needs one
of the store buffer's two slots. The store buffer counts a slot as reserved
for each of these:

* an op it has loaded whose result it has not taken yet, including one
  whose result sits in its result register,
* a filled slot, whose lock is shown and whose write has not landed,
* an install grant (StGrant with ``install`` set) in its result register,
  which is the cycle after the T2 of the grant.

It loads an op only while fewer than two slots are reserved, and while any
of its entries waits on an MSHR only while none is, so one slot stays for
the install grant. An entry counts as waiting from the cycle its StWait sits
in the result register. ``st_inst_room_i`` is high while fewer than two
slots are reserved, and it is decoded from the store buffer's registers in
the same cycle.

T0 admits a pass that grants a store entry (a second pass whose ``fb_perm``
names a store entry, or an upgrade whose ``inst_o.perm`` does) only while ``st_inst_room_i`` is high and no other such pass is in the replay
register, T1 or T2. The reservation is kept through a return to T0 and ends
at T2, or when T1 sends a second pass back to waiting, so the slot is
counted without a gap. The two slots are never exceeded, because an op
loaded while such a pass is between T0 and T2 found both slots free, since
an entry waits. Stores to other lines drain one op at a time while a miss
is open, which is the cost of the reservation.

Waiting snoops. T0 admits no store op while ``snp_wait_o`` is high, but an
install grant does not look at the wait slots, so the snoop budget must
count its lock as it counts that of an SC with its reservation. A store op
admitted in the cycle before a snoop starts to wait can still be granted in
T1 in the next cycle. The snoop's line is locked then, so that grant is on
another line and the snoop does not wait for it. A waiting snoop's line is
locked or held, so it is in a way in E or M, while an installing line is in
the fill buffer or in S or O. The grant therefore never locks the line of a
waiting snoop, and since the store slots are served in grant order it never
delays the write that such a snoop waits for. A snoop that reaches the
granted line later waits for one lock like any other. Such a snoop can be
woken in the same cycle as an older waiting snoop and take one T0 cycle
ahead of it.

No snoop can take the line between the home's grant and the install grant.
The home sends the next snoop on a line only after the CompAck (H1 and H2 in
the chapter "Fabric protocol"). The CompAck of a Comp leaves after
``inst_done_o``. A fill buffer line whose targets include a store or atomic
target at its last beat keeps its CompAck until ``inst_done_o``, unless the
CompData carried the error flag. Such a line installs nothing, so its CompAck
leaves at the last beat as before. Targets join a fill buffer line only
until its last beat, so no target arrives after the CompAck has left. Snoops
of earlier transactions were answered before the home sent the CompData.

Progress bound. Outside the error cases, a store or atomic is woken without
a grant only when no MSHR was free for the Upgrade of the second pass that
handed it over, so every such wake needs all MSHRs busy at that install.
After the MissRetry the MSHRs hold load misses off new MSHRs until a
permission miss takes one (chapter "Microarchitecture", MSHRs and state
pipe), so a new ReadShared for the line can open only after another
permission miss has taken an MSHR. Once the operation's own Upgrade or
ReadUnique is sent, its install grants it. The error cases are these:

* The CompData carried the error flag. The entry is dropped, or the atomic
  is answered ERROR.
* The CompData's grant failed the grant check of the MSHR, which is a
  protocol error of the home. The target is woken and asks again.

Verification checks this form: between the transfer of a store, LR, SC or
AMO and its write (for an LR, its read), the cache sends at most one
ReadUnique or Upgrade for the operation's line. An operation whose line saw
a CompData with the error flag or a protocol error (``ERR_STATUS.FILL`` or
``ERR_STATUS.PROTOCOL``) in that time is left out of the check. Retries
that send nothing (StRetry, AmoResRetry, MissRetry) stay bounded by the
turns at T0 and by the hold of load misses in the MSHRs. An SC admitted
while its hold window is open still succeeds.

T2: writes and messages
-----------------------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Operation
     - T2 action
   * - snoop
     - state and owing flag of the hit way, or ``fb_snoop_o``, or the victim
       buffer entry marked stale; SnpResp queued; snoop read queued or fill
       buffer data copied to the snoop data buffer, or the owed data slot
       written and its id queued for the read-out; ``EvnSnoop`` notice when
       a valid line becomes I
   * - first pass
     - whole row written with the new tag in the victim way and the victim's
       state written to I; a dirty victim (M or O) goes to the victim buffer
       with WriteBack and a clean one (E or S) sends Evict; ``EvnReplace``
       notice; one bank queue entry for the victim read, then the fill write
   * - second pass
     - state from the fill buffer line (a snoop may have changed it), or M
       when it grants a writing target, micro-tag and pseudo-LRU fill,
       ``inst_done_o``, and the install grant on ``st_res_o`` or
       ``amo_res_o``, or the Upgrade on ``perm_req_o``, with
       ``inst_done_taken_o``
   * - upgrade
     - state M, ``inst_done_o``, the install grant as for a second pass, and
       the victim buffer line and REQ slot reserved at T0 given back
   * - owed read-out
     - snoop read queued and owing flag cleared, or fill buffer data copied
       to the snoop data buffer, and the owed data slot freed
   * - store op
     - ``st_res_o``, and ``perm_req_o`` for a permission miss; state M for a
       grant on a line in E
   * - atomic op
     - ``amo_res_o`` and ``perm_req_o`` as for a store op. A line that leaves
       is written I, a dirty one goes to its victim buffer line with
       WriteBack and a clean one sends Evict, with an ``EvnMaint`` notice. A
       WriteClean allocates its entry. Reservations not used are given back
   * - WbGo pass
     - state E from M or S from O, and a bank read of the way into the
       entry, after which WbData leaves

Install ordering follows from the two passes. The victim is I before its
data can be overwritten, and the fill write sits in the same bank queue
entry behind the victim read. The new state is written by the second pass,
which is admitted only after the fill write has landed. In between, a load
finds the new tag in I, misses and gets RETRY from the fill buffer compare,
and a snoop finds the line in the fill buffer.

The bank queue is a FIFO in front of the data array's line port. A line
operation is granted on all eight banks at once, and read data is captured
one cycle after the grant. The victim buffer sends WbData after WbGo, and a
stale entry frees on WbStale once its SnpData has left. DAT out takes snoop
data ahead of writebacks, sends the two beats of a line with no beat of
another line between them, and holds one line in its output buffer.

T2 raises ``touch_valid_o`` with ``touch_line_o`` for every snoop and every
line that leaves a way, by replacement, CBO or walk, so the atomic unit can
clear its reservation. ``amo_wb_done_o`` pulses when the victim buffer line
of the latest AmoResWb has freed, after its WbData has gone to DAT out or
WbStale has arrived.

Stalls
------

Only these stalls exist, and there are no bypasses.

* T0 issues no shadow read in a cycle when T2 writes a row. Only a second
  pass, which needs no row, is admitted in that cycle.
* An operation in T1 on the set of the operation in T2 goes back to T0 and
  reads the row again. T0 admits nothing in that cycle, so the replay
  register is free and goes first in the next cycle.
* A store or atomic locks its line from its T1 grant, or the T1 of the
  install that grants it, until its bank write has landed, for at most the
  cycles given under "Line locks" below. An LR holds its line for the
  programmable window (at most 12 cycles).
* The store buffer registers its result, so ``lock_valid_i`` shows a granted
  line two cycles after the T1 grant, in the cycle after the StGrant result.
  In the cycle between, the store is in T2 and any operation on the same set
  in T1 goes back to T0. An operation that reaches T1 later sees the lock,
  so a woken snoop, a victim choice or another store never passes a granted
  store.
* T0 admits no store op while ``snp_wait_o`` is high, and no store op needs
  an RSP or REQ slot.
* T0 admits a second pass or an upgrade that grants a store entry only while
  ``st_inst_room_i`` is high and no other such pass is between T0 and T2.
* A snoop that meets a locked or held line waits in a slot. While any snoop
  waits, T0 admits no store op and no atomic op other than an SC with a
  valid reservation on its held line. An install grant still locks its
  line, which is never that of a waiting snoop.
* An install writes the victim's state to I before the fill data, and the
  new state after it.

Line locks
----------

T1 locks the line of every store and every LR, SC or AMO that it grants,
and the lock ends when the locked bank access is done. While a line is
locked, snoops on it wait in a slot, and victim choice, WbGo passes, CBOs
and walk steps leave it alone. The time a lock lasts therefore adds straight
to a snoop's answer, so we bound it by giving the locked accesses the first
ranks at the data banks.

Bank ranks
~~~~~~~~~~

Each bank of ``gl_data_arr`` grants one requester a cycle, in this order.

#. The store port: the partial-word read, and then the write, of the oldest
   granted store.
#. The atomic port: the read, and then the write, of the locked access.
#. The state pipe's line port, once raised.
#. Mispredict replay reads, once raised.
#. S1 reads, once raised.
#. Mispredict replay reads.
#. The state pipe's line port: fill writes, and victim, snoop, owed and WbGo
   reads from the bank queue.
#. S1 reads.

A requester is raised when it has been refused 3 times in a row, and it
drops back when it is granted or stops asking. The line port and the S1
reads count cycles. A replay read counts asks, because a refused replay asks
again only two cycles later, after S2 has read its tags once more. Its count
is kept over one cycle without an ask and cleared after two. Between the two
pipes a raised read goes before a plain one, and otherwise round robin
decides, with one pointer per bank for S1 reads and one for replays. A
pointer moves past every winner.

The line port takes all eight banks or none, so it is granted only when no
requester above it asks for any bank. The store port takes all its selected
banks at once, and nothing outranks it. The store port and the atomic port
never ask in the same cycle, because the atomic unit sends its op only to an
empty store buffer and keeps the buffer empty until its response. A locked
access is therefore granted in the cycle in which it first asks, whatever
the loads, fills and snoops do at its bank.

A locked access holds its bank for exactly one cycle and never asks twice.
Two stores with partial words, granted in consecutive cycles, take the store
port for 4 cycles in a row. No run is longer, because a third grant needs the
first store's slot, which is free from the cycle after that store's write
(f). The second store writes in f+1 at the latest.

* An op loaded in f is in T0 in f+1 at the earliest and has its first
  access in f+5.
* An install pass for a waiting entry can be in T0 in f itself, since
  ``st_inst_room_i`` rises then. Its grant leaves T2 in f+2, sits in the
  result register in f+3 and has its first access in f+4.

Either way at least two free cycles follow the second store's write. An
atomic takes its bank in two single cycles with two free cycles between
them. An S1 read or a line port operation that loses
to a locked access asks again in the next cycle. A replay read that loses to
it is asked again two cycles later.

Every other requester is granted within the bound below. A wait is counted
from its first refusal and restarts in every cycle in which a locked access
asks for the bank (for the line port, any bank), because the locked ports
outrank everything for as long as their own runs last.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Requester
     - Refused at most
     - Reason
   * - line port
     - 3 cycles
     - Once raised, only a locked access can refuse it.
   * - replay read
     - 6 asks
     - 3 refusals raise it. After that the other pipe's raised replay can win
       once, and the raised line port twice, since after a grant the line
       port needs 3 more refusals and so never takes two asks in a row.
   * - S1 read
     - 10 cycles
     - 3 refusals raise it. The raised line port and each pipe's raised
       replay need 3 refusals after each grant, so together they take at
       most 3 of any 4 cycles. The other pipe's raised S1 read takes at most
       one of the cycles left.

With the store port's runs of at most 4 cycles, the line port is refused at
most 7 cycles in a row. Under a flood of replays it still gets one cycle in
four. A load that meets no other requester at its bank is granted at once,
so the hit latencies of 3 and 4 cycles are unchanged.

The concurrent assertions ``a_coh_wait``, ``a_coh_run``, ``a_replay_wait``
and ``a_s1_wait`` in ``gl_data_arr`` check these bounds, and
``a_coh_raised_first`` checks that a raised line port is refused only by a
locked access. The store buffer testbench models the ranks, checks every
grant and every wait in every cycle, and reports the longest waits.

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 15 15

   * - Test (``make -C dv/st_buf run``)
     - Line port, in a row
     - Line port, restarted
     - Replay, asks
     - S1 read, cycles
   * - ``TEST=replay_flood``, every pipe replays on bank 0 in every cycle
     - 3 (3)
     - 3 (3)
     - 2 (1)
     - none
   * - ``TEST=busy_bank``, stores, replays, S1 reads and line port
     - 7 (7)
     - 3 (3)
     - 5 (2)
     - 7 (4)

The figures are for the large build, and in parentheses for the small build
(``CFG=small``), at ``SEED=1``.

Lock bound
~~~~~~~~~~

A lock is counted from the cycle t in which T1 grants, through the cycle in
which its bank write is granted. The word is in the bank at the end of that
cycle. The result leaves T2 in t+1, the lock is shown on ``lock_valid_i``
from t+2, and it drops in the cycle after the write grant. An LR writes
nothing, and its lock ends with its read grant.

The store buffer registers the result before it acts on it, because the
StWait or StRetry of a permission miss is decided by the MSHR allocation late
in t+1. A granted store therefore shows its lock from that register in t+2
and asks for its bank from t+3.

.. list-table::
   :header-rows: 1
   :widths: 40 30 15 15

   * - Granted access
     - Bank accesses
     - Lock, cycles
     - Shown, cycles
   * - store with full words only
     - write in t+3
     - 4
     - 2
   * - store with a partial word
     - read in t+3, write in t+4
     - 5
     - 3
   * - store with a partial word, granted in the cycle after a store with
       a partial word
     - waits in t+3, read in t+4, write in t+5
     - 6
     - 4
   * - AMO, or SC of a W
     - read in t+2, word registered in t+3, add and compare in t+4, write
       in t+5
     - 6
     - 4
   * - SC of a D
     - write in t+2
     - 3
     - 1
   * - LR
     - read in t+2
     - 3
     - 1

The bound is 6 cycles for a store and for an atomic (4 shown).
Only the oldest of the store buffer's two lock slots uses the bank port, so a
store waits for the older slot's accesses. The older store was granted in
t-1 at the latest and has its write in t+3 at the latest, so the wait is one
cycle at most. No other locked access competes, no read is refused, and
fills, victim, snoop and WbGo reads and loads all rank below. The store
buffer's lock slots and the atomic unit's lock assert their shown bounds.
The store buffer testbench checks every store write against the bound and
every store port run against its length, and its test ``st_buf_busy_bank``
keeps both load pipes and the line port on the stores' banks in every cycle.

Snoop budget
~~~~~~~~~~~~

Every snoop must be answered within 32 cycles while REQ and DAT out are
stopped. A snoop that arrives on SNP in in cycle a and meets nothing is in
T0 in a+1, in T1 in a+2 and in T2 in a+3, which pushes its SnpResp into the
RSP queue. The queue shows it in a+4 and the RSP flit register sends it in
a+5, so the answer takes 5 cycles. REQ and DAT out play no part in this.

A snoop on a locked or held line waits in a slot and is woken in the first
cycle in which no lock or window shows its line. While it waits, no new lock
or window opens on its line, except the lock of an SC that the window lets
through. It therefore waits for one lock, or for one hold window and then
that SC's lock. The cases below take a snoop that reaches T0 in the cycle
after it arrives.

* Lock. The owner is granted in T1 in t, and the snoop arrives in t-1. In
  t+1 it is in T1 behind the owner's T2, on the same set, and goes back to
  T0. In t+3 it reaches T1 again, sees the lock and moves to a slot. It is
  woken in the cycle after the write grant, at t+6 for a store or an
  atomic, and is answered 4 cycles later, in t+10. That is 11 cycles.
* Hold window and SC. The LR is granted in T1 in t, the snoop arrives in
  t-1, goes back to T0 as above and waits from t+3. The window shows
  ``LR_HOLD`` cycles (H) from t+2, and an SC admitted to T0 in its last
  cycle is in T1 in s = t+H+2. If an operation on the same set, admitted
  just before the SC, is in T2 in s, the SC goes back to T0 and is granted
  from T1 in s+2, because it was admitted inside the window. The snoop is
  woken in s as the window ends, meets the SC in T2 in s+3, goes back to T0
  and sees the SC's lock in T1 in s+5. A W-sized SC writes in s+7, and the
  snoop is woken in s+8 and answered in s+12. That is H+15 cycles. Without
  the SC's return it is H+13.

After its wake a snoop goes second only to the replay register, but T0
admits nothing in a cycle in which T2 writes a row, except a second install
pass. Only the two operations already in T1 and T2, or one of them and the
replay register, can write a row after the wake, because no first pass is
admitted while a snoop is woken. A second pass on the snoop's set admitted
in one of those cycles sends the snoop back from T1 once more. Together
these add at most 4 cycles. Snoops woken in the same cycle on other lines go
one a cycle in slot order and add one cycle each.

The sums are therefore 15 cycles after a lock and H+19 after a hold window
and SC, which meets 32 for ``LR_HOLD`` up to 13. ``LR_HOLD`` is therefore
limited to 12, its reset value, which leaves one cycle for a snoop woken in
the same cycle on another line. Snoops already queued on SNP in ahead of this
one add their own T0 cycles, which this budget does not bound. The longest answer measured in the top-level tests is given in the
README's "Measured results".

Eviction notices
----------------

T2 pushes a notice for every line that leaves a valid state, and raises
``notice_mark_o`` in the same cycle. A notice is released once every load
pipe has shown ``notice_clear_i`` in a later cycle. When the queue
(``Cfg.NumNotice`` entries) is full, its entries fold into one ``all_lines``
notice, which is released the same way and goes out ahead of later notices.

Model
-----

``model/gl_state_pipe.m`` is the state pipe of one set, cycle by cycle, with
the admission order and stalls above and no others. One rule is the clock. It
admits at T0, decides at T1, writes at T2, grants the bank queue or lands a
locked write, and counts down the hold window. T0 and T1 decide on the state
from before the clock edge, as the registers of the RTL do, so nothing that
T2 writes is seen by T0 or T1 in the same cycle. The other rules are the
home, the MSHRs, the store buffer and an atomic source, and at most one of
them fires between two clocks. Data is a line name and a flag that says
whether it is the latest copy, so a stale or misplaced copy is seen wherever
it is sent.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Size
     - Value
   * - ways, lines mapping to the set (symmetric)
     - 2, 3
   * - fill, victim and snoop data buffer lines
     - 2, 1, 1
   * - RSP slots, snoops open at once
     - 1, 1
   * - reads in MSHRs and the fill buffer
     - 2
   * - store buffer requests, atomic requests (never both at once)
     - 1, 1
   * - hold window, lock shown at most, ``InstPassLimit``
     - 4 cycles, 3 cycles (4 in both copies of ``make model``), 8 snoops

T0 follows the RTL in these details.

* The owed read-out ranks right below the woken snoops and takes the oldest
  owed line first. A first pass that went back to waiting while its line
  owes data is not offered again until the read-out.
* A second pass may go in a cycle in which T2 writes a row.
* A second pass that was refused goes ahead of the install channel in the
  next cycle.
* The install channel offers any waiting fill or granted upgrade, because the
  round robin of the MSHRs is left free. An upgrade takes a victim buffer
  line as a fill does.
* New snoops stand back once ``InstPassLimit`` of them went ahead of a
  waiting install.
* The store buffer and the atomic source send no request while a snoop waits
  in a slot, except an SC with its reservation on its held line. T1 then
  grants without looking at the wait slots, and the lock is seen from the
  cycle after T2.

T1 decides a store request in this order.

#. A locked or held line is retried (StRetry).
#. A line in E or M that owes nothing is granted (StGrant), and T2 writes M.
#. A line in S or O that owes nothing asks the MSHRs for an Upgrade.
#. A line that owes data, or sits in the fill or victim buffer, is retried.
#. A missing line goes to the MSHRs, which take the store as a target, refuse
   it while its line is in a buffer, or open a ReadUnique.

An LR that misses, or finds its line in S or O, asks in the same way, and one
whose line is in a buffer or owes data is retried. A store or LR that became
a target waits until the install of its miss grants it (section Install
grant). A second pass in E or M and an upgrade grant and lock the line in
T2, a second pass in S or O sends the target's Upgrade in the same T2, and
the home sends no snoop on a fill buffer line with a target, because its
CompAck waits for the install.

It checks the following.

* No row is written from a stale read (asserted at every row write).
* No two ways hold one line, and no line is both in a way and in the fill
  buffer.
* A valid way holds its own line's data.
* No store data is lost. A locked write lands only in its own line in M, and
  the latest copy of every line is always somewhere: in memory, a way, or
  the fill, victim or snoop data buffer.
* SnpData and WbData carry the latest data.
* An Upgrade is answered with Comp only while the line is still in S or O,
  so a line with an open Upgrade is never a victim.
* A victim buffer line reserved in T0 belongs to a fill or upgrade that is
  still in the pipe.
* An SC admitted while its window is open succeeds.
* A snoop waits in a slot for at most the hold window and one lock.
* Between the arrival of a store or LR and its grant, at most one ReadUnique
  or Upgrade is sent for it. This is the progress form of the section
  Install grant, without its error cases, which the model does not have.
* A store or LR is never woken by the install of its miss, since the model
  has no MissRetry and no error CompData.
* No fill buffer line owes snoop data. Only a fill granted M can owe data in
  the model, and every such fill is a ReadUnique with its store or LR
  target, whose CompAck waits for the install.
* Every case below is reached (``cover``): a snoop waits, an operation goes
  back to T0, a way owes data, an owed read-out is in T1 while an install
  waits, a snoop finds the victim buffer, a dirty victim waits for WbGo, an
  SC holds its lock, an LR window is open, an SC is admitted inside its
  window, a Comp is installed, two installs are between their passes, a
  CompAck waits for the install, an install or an upgrade grants its store
  or LR, and a second pass hands its target to an Upgrade.

The invariant on fill buffer lines replaced the cover point for a fill buffer
line that owes data, which is no longer reached. The owed fill buffer path,
the second pass check for owed data and the hold of a retried first pass are
therefore reached only when ``AckAtInstall`` is off. The specification still
needs them for the fills that the model leaves out (a grant that fails the
grant check).

``make model`` runs the model as two copies, because the whole model runs
past five minutes on a busy shared machine. One copy has the store buffer only
(``Atomics`` false, and the three cover points of LR and SC removed), the
other has the atomic source only (``Stores`` false). Both show a lock for 4
cycles (``LockCycles``). The two sources never
have a request open at once in the model anyway, so the split loses only the
sequences in which a store follows an LR and SC, or the other way round, on
state that the other source left. ``make model-state-pipe-full`` runs the
whole model outside ``make model``.

CBOs, WriteClean and the flush walker are not in the model. Their rules are
covered by the unit tests ``coh_amo_*``, including the random tests with
atomic ops mixed in.

It leaves out the following, to stay near five minutes.

* Loads. Their side is the fill and victim buffer compare, which the model
  has as the rule that a read waits while its line is in either buffer.
* The eviction notice queue and its order against load responses.
* More than one open snoop. Snoops to other sets appear only as users of the
  snoop data buffer, which they take while a snoop of this set is queued.
  With one open snoop the next one cannot arrive before a bounced install has
  gone through the replay register, so the pass counter never gets past one
  and the model cannot show installs starving behind snoops. That case is covered by the unit test ``coh_snoop_flood`` and the
  ``same_set_snoop_flood`` tests of the top-level testbench.
* The turn of the lowest sources. For the same reason a store request or
  an owed read-out never waits behind more than one snoop, so the model has
  no ``LowPassLimit`` counter. The ``stores_snoop_flood`` and
  ``same_set_stores`` tests of the top-level testbench cover it.
* Most of the owed data order. The model has the rules of the section "Owed
  data" (``OwedOrder``), but a snoop stays open until its data has left, so
  with one open snoop at most one line owes data at a time. Oldest first and
  the rule that a snoop in T1 takes no buffer line while owed data waits are
  therefore never exercised, and only the rank of the read-out above the
  installs is. The model counts no cycles either. The unit tests
  ``coh_owed_bound`` and ``coh_small_owed_bound`` cover the order and the
  bound.
* The store buffer's lock slot reservation (``st_inst_room_i``). The model
  has one store request at a time, so a slot is always free for the grant.
* A MissRetry for the Upgrade of a hand-over, and error CompData. The MSHRs
  always take the Upgrade, so no target is woken.
* REQ slots. The reservation count of the fabric port's queue is not
  modelled, so no REQ slot is ever short.
* The store buffer's back-off. A retried store may ask again in the next
  cycle, which only makes retries more frequent.
* SnpInvalid. In the pipe it takes the same path as SnpUnique and only drops
  the data flag, and the home sends it only where another holder keeps the
  data, which this one-cache model cannot show.
* CompData with E for a ReadUnique. Reads that share grant S or E, and a
  ReadUnique is granted M.
* Events in the same cycle. At most one home or requester event happens
  between two clocks, which still allows every order of events.
* Early landing. A locked write lands at the latest cycle (``EarlyLanding``).
* Long locks outside ``make model``. The model file shows a lock for at
  most 3 cycles (``LockCycles``). Both copies of ``make model`` set it to 4,
  the longest lock shown under "Line locks" above (a store behind another
  store, an AMO or a W-sized SC), and the check that a snoop waits for at
  most the hold window and one lock follows the parameter. The whole model
  in ``make model-state-pipe-full`` runs at 3.
* Other requesters of the banks. The bank queue is granted in every cycle in
  which no locked write lands.
* Progress beyond the snoop bound. The liveness form (a quiet state is
  reachable from every state) ran several times as long as the state search,
  so install and victim buffer progress is covered by the testbench instead.

Counterexamples
---------------

Each stall can be switched off by a constant at the top of the model. With
one switched off, the model stops at the first error below. The unit test in
the last column covers the same case in the RTL, and each of them fails when
the matching rule is taken out of the RTL.

.. list-table::
   :header-rows: 1
   :widths: 18 54 28

   * - Switched off
     - First error
     - Unit test
   * - ``RowStall``
     - An install's T2 writes the row in the cycle in which a second install
       to the set reads it. The second install writes the old tag back over
       the first one's way. This needs two victim buffer lines (see below).
     - ``coh_same_set``
   * - ``SameSetReturn``
     - A SnpUnique in T1 finds its line in the fill buffer while the line's
       second pass is in T2 with the granted M. The snoop answers I with the
       data, and the second pass still writes M, so the way holds a line
       that the home no longer lists.
     - ``coh_same_set``
   * - ``LockLine``
     - A SnpShared passes the line of a granted store before the store's
       write has landed. The old data is sent, and the write lands in a line
       in O.
     - ``coh_lock_wait``
   * - ``HoldLine``
     - A snoop on the reserved line goes ahead while the window is open and
       clears the reservation, so an SC admitted inside the window fails.
     - ``coh_lock_wait`` (held lines arrive as lock inputs)
   * - ``KeepUpgrade``
     - An install takes a line in S with an open Upgrade as its victim, and
       the home then answers the Upgrade of a line that is gone.
     - ``coh_upgrade_not_victim``
   * - ``VictimFirst``
     - The fill write lands before the victim read. The victim buffer takes
       the new line's data, and the dirty line's data is lost.
     - ``coh_evict``
   * - ``StateAfterData``
     - The new state is written by the first pass. The way is valid while
       the line is still in the fill buffer, before its data has landed.
     - ``coh_fill_buffer_snoop``
   * - ``UpgradeRelease``
     - A load miss installs a line in S, a store to it sends an Upgrade, and
       Comp is admitted from the install channel with a victim buffer line
       reserved. T2 writes M and never frees that line. Once every victim
       buffer line is lost this way, no fill or upgrade is admitted again.
     - none yet
   * - ``InstallGrant``
     - A store misses and its ReadUnique is granted M. The second pass
       writes M and wakes the store, and CompAck leaves. The home's
       SnpShared is admitted ahead of the woken store, which is in T1 while
       the snoop is in T2 (O, data) and goes back to T0. In T1 again it finds
       O, and T2 sends an Upgrade, the second request for one store.
     - ``coh_install_grant``, not yet run without the rule
   * - ``AckAtInstall``
     - A store misses and its ReadUnique is granted M, and CompAck leaves at
       the last beat. A SnpShared reaches the fill buffer line before the
       second pass, while another set holds the snoop data buffer line, so
       the line owes its data. With a free buffer line instead, the second
       pass finds O, hands the store to an Upgrade and sends the second
       request.
     - ``coh_install_grant``, not yet run without the rule
   * - (none)
     - A snoop leaves owed data in a fill buffer line whose second pass is
       already in the pipe, and the pass frees the line together with the
       data. The second pass check in T1 was added for this. With the
       CompAck held until the install, this needs ``AckAtInstall`` off.
     - ``coh_second_pass_snoop``

``RowStall`` gives no error at the committed size. A first pass holds the
only victim buffer line until its T2, so no other first pass can read the
row in the cycle it is written. With ``NumVict`` set to 2 (and
``BankQDepth`` to 5) the model stops at the error above after 12,621 states.

``UpgradeRelease`` is the rule that T2 of an upgrade frees the victim buffer
line and the REQ slot that it reserved in T0, as a fill with a clean victim
does. Without it the reservations leak one per upgrade, and the install
channel stops for good after as many upgrades as there are victim buffer
lines (4 in the large build, 2 in the small one).

``SnoopBlocksNew`` changed nothing at this size in the model before the
install grant. With ``UpgradeRelease`` on, the run without it reached the
same 8,639,504 states. A snoop waits only on the lock or hold
window of the one request that the store buffer and the atomic source have
open, so no other request is ready while it waits, except the SC that may
pass it.

Runs
----

Rumur and ``cc -O2 -mcx16`` as in ``make model``, on a machine shared with
other jobs. The time is rumur's own search time. The state count at an error
changes from run to run, because the threads reach it in a different order.

.. list-table::
   :header-rows: 1
   :widths: 40 8 16 16 10 10

   * - Run
     - Threads
     - States
     - Rules fired
     - Search
     - Load
   * - ``make model``, SnpShared copy
     - 2
     - 1,546,502
     - 9,084,424
     - 103 s
     - about 9
   * - ``make model``, SnpUnique copy with one load miss at a time
     - 2
     - 823,181
     - 5,072,868
     - 53 s
     - about 9
   * - copy without the atomic source, run by hand at low priority
     - 4
     - 2,858,799
     - 17,203,329
     - 958 s
     - about 20
   * - copy without the atomic source, with a lock of 3 cycles
     - 4
     - 2,773,638
     - 16,730,730
     - 103 s
     - about 7
   * - copy without the store buffer
     - 4
     - 5,307,122
     - 31,928,142
     - 151 s
     - about 7
   * - copy without the store buffer, with a lock of 3 cycles
     - 4
     - 5,223,210
     - 31,462,322
     - 209 s
     - about 12
   * - ``OwedOrder`` off, no atomic source, stopped by hand
     - 2
     - 6,450,000
     - 17,870,441
     - 400 s
     - about 8
   * - ``make model-state-pipe-full``
     - 4
     - 8,072,177
     - 48,863,632
     - 274 s
     - about 11
   * - whole model, without the newest checks (see below)
     - 4
     - 8,072,177 (error)
     - 48,863,632
     - 719 s
     - about 20
   * - ``InstallGrant`` off
     - 1
     - 375,152 (error)
     - 1,598,916
     - 45 s
     - about 20
   * - ``AckAtInstall`` off
     - 1
     - 76,612 (error)
     - 315,451
     - 11 s
     - about 20

``make model`` used to run a copy without the atomic source (the store copy)
and one without the store buffer (the atomic copy). Before the store copy's
lock went from 3 to 4 cycles, ``make model`` took 125 s and 171 s of wall
time for the two copies, with their generation and compilation. With the
lock of 4 cycles, a run of the store copy inside
``make model`` on a loaded machine ran past the 300 s limit and failed, so
we ran the copy by hand at low priority. It found no error and hit every
cover point with 3% more states than at 3 cycles. At a load of about 8,
``make model`` passed the store copy in 126 s of search and stopped the
atomic copy at 300 s, and the atomic copy alone passed in 138 s at a load
of about 3. The ``OwedOrder`` run found no error
before it was stopped, with its queue still growing, so the old order gives
the store copy more than twice the states. The whole model was run by hand before the check
that no target is woken by its install, the invariant on fill buffer lines
and the cover points of the install grant and the owed read-out were added,
none of which changes the states. Its one error was the cover point for a fill buffer line that
owes data, which it never reached, and which the invariant replaced.
``make model-state-pipe-full`` then found no error and reached every cover
point. Its 274 s are below the limit of ``make model`` only on a lightly
loaded machine. ``make model`` now runs one copy with SnpShared only and one
with SnpUnique only and one load miss at a time, and took 142 s as a whole at
a load of about 9 and 268 s at a load of about 13. The Murphi models notes,
section State pipe model, say what each copy leaves out.

Rules for the neighbouring units
--------------------------------

* ``gl_mshr`` drops ``fb_valid_o`` in the cycle after ``inst_done_i`` and
  applies ``fb_snoop_i`` and ``upg_convert_i`` at the same edge, because T1
  of the next operation on the set reads them.
* ``gl_mshr`` shows the store entry or atomic waiting on each fill buffer
  line on ``fb_perm_o`` and on an upgrade in ``inst_o.perm``, and keeps both
  stable while the pass is in the pipe, since no permission miss can join a
  line that is being installed. With ``inst_done_taken_i`` it sends no wake
  to that target. A fill buffer line that holds a store or atomic target at
  its last beat, and has no error flag, holds its CompAck until
  ``inst_done_i``. A permission miss marked ``perm_handover_i`` is not
  compared with the fill buffer line of the ``inst_done_i`` in that cycle.
* The lock owners (store buffer and atomic unit) present every locked line
  and every line held by an LR window on ``lock_valid_i``, ``lock_line_i``
  and ``lock_way_i``. They show the lock (and for an LR the hold window) of
  every grant, including an install grant and the grant of an op admitted
  before ``snp_wait_o`` rose.
  T0 admits no store op while ``snp_wait_o`` is high, and no atomic op
  other than an SC with a valid reservation on its held line.
* The second pass writes the micro-tag of its fill buffer line
  (``fb_utag_i``), which the MSHR keeps from the first target of the miss.
* The store buffer sends no second op for an entry before the result of the
  first, and presents a granted line on its lock inputs from the cycle after
  the StGrant result until the bank write has landed. An StGrant with
  ``install`` set goes to an entry that waits on an MSHR and ends no op. The
  store buffer raises ``st_inst_room_i`` while fewer than two of its lock
  slots are reserved, counted as in the section Install grant, and while an
  entry waits on an MSHR it loads an op only while none is.
* A store op is answered two cycles after it transfers, or four cycles after
  when it goes back to T0 once. It never waits in a slot.
* The atomic unit has one op open at a time, and its result comes two
  cycles after the transfer, or four after a return to T0. After
  AmoResRetry it sends the op again, and after AmoResWait it waits for
  ``amo_wake`` or ``amo_wake_err`` of the MSHRs, or for an AmoResGrant with
  ``install`` set, which it takes as the grant of its op.
* The atomic unit presents its read-modify-write lock in slot
  ``NumStLocks`` from the cycle after AmoResGrant until its bank write has
  landed (for an LR, until its bank read has returned), and the LR hold
  window in slot ``NumStLocks+1`` from the cycle after the LR's grant. The
  window closes when an SC on the line starts its locked access, in the
  same cycle as the lock opens, or when a CBO or flush-all starts.
