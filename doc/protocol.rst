Fabric protocol
===============

The cache talks to one home over a directory MOESI protocol of our own. The
home keeps, for every line, the set of caches that hold it and which of them
owns it, and it serializes the transactions on a line. A cache asks the home
for a line or for write permission on REQ, the home snoops the other holders on
SNP, and the answers come back on RSP and DAT. The cache never talks to another
cache directly. Data always passes through the home.

The rules below bind three parties: the cache RTL, the home model in our
testbench and the home node block that will follow. Where a rule is the home's,
it is marked as a home obligation (H1 to H10) so that tests can name it.

Links and flits
---------------

The port has six links in four channel classes. Every link carries ``valid``
and a flit, and a credit wire runs back from its receiver. The flit types are
in ``gl_pkg``.

========== ========= ====================== =====================================
link       direction flit type              messages
========== ========= ====================== =====================================
REQ        out       ``gl_req_flit_t``      ReadShared, ReadUnique, Upgrade,
                                            WriteBack, WriteClean, Evict
SNP        in        ``gl_snp_flit_t``      SnpShared, SnpUnique, SnpInvalid
RSP out    out       ``gl_rsp_out_flit_t``  SnpResp, CompAck
RSP in     in        ``gl_rsp_in_flit_t``   Comp, WbGo, WbStale
DAT out    out       ``gl_dat_out_flit_t``  WbData, SnpData
DAT in     in        ``gl_dat_in_flit_t``   CompData
========== ========= ====================== =====================================

A transaction of the cache is named by ``txn``, which is ``{victim, index}``.
With ``victim`` low, ``index`` is the MSHR that sent the read or upgrade. With
``victim`` high, it is the victim buffer entry of a WriteBack or WriteClean.
A snoop is named by the home's ``snp_id``, which the cache returns unchanged.
The home can have up to 64 snoops open at a cache, one per ``snp_id``, and
the cache keeps the data it still owes a snoop under that id (H6).

REQ (``gl_req_flit_t``)

============= ===== =============================================================
field         bits  meaning
============= ===== =============================================================
``op``        3     ``gl_req_op_e``
``txn``       5     MSHR or victim buffer entry; zero for Evict
``line``      50    PA[55:6]
``crit_beat`` 1     beat the home sends first: PA[5] of the first target when
                    that is a load, and zero when it is a store or atomic
                    (every Upgrade and converted upgrade) and for every
                    request that is not a read
============= ===== =============================================================

SNP (``gl_snp_flit_t``)

============= ===== =============================================================
field         bits  meaning
============= ===== =============================================================
``op``        2     ``gl_snp_op_e``
``snp_id``    6     snoop id, returned in SnpResp and SnpData
``line``      50    PA[55:6]
============= ===== =============================================================

RSP out (``gl_rsp_out_flit_t``)

============= ===== =============================================================
field         bits  meaning
============= ===== =============================================================
``op``        1     SnpResp or CompAck
``id``        6     ``snp_id`` of a SnpResp; ``txn`` of a CompAck, zero-extended
``state``     3     final state after a snoop: I, S or O; zero for CompAck
``data``      1     SnpData follows (two beats on DAT out)
============= ===== =============================================================

RSP in (``gl_rsp_in_flit_t``)

============= ===== =============================================================
field         bits  meaning
============= ===== =============================================================
``op``        2     Comp (upgrade granted), WbGo (send the data), WbStale (no
                    data wanted)
``txn``       5     MSHR of the upgrade, or victim buffer entry
============= ===== =============================================================

DAT out (``gl_dat_out_flit_t``)

============= ===== =============================================================
field         bits  meaning
============= ===== =============================================================
``op``        1     WbData or SnpData
``id``        6     ``txn`` of the WbGo for WbData, ``snp_id`` for SnpData
``beat``      1     which half of the line; beat 0 leaves first
``data``      256   line bytes 32 x ``beat`` up
============= ===== =============================================================

DAT in (``gl_dat_in_flit_t``)

============= ===== =============================================================
field         bits  meaning
============= ===== =============================================================
``txn``       5     MSHR that sent the read or converted upgrade
``grant``     3     S, E or M; equal in both beats
``beat``      1     which half of the line; the requested beat comes first
``error``     1     the home could not read the line; equal in both beats
``data``      256   line bytes 32 x ``beat`` up
============= ===== =============================================================

On DAT in, no beat of another transaction may come between the two beats of
one CompData, but idle cycles may. The cache takes a fill buffer line at the
first beat and frees it only after the install, so with beats of several reads
interleaved the head of DAT in could wait for a fill buffer line that only a
second beat behind it can free. The cache does not check this rule, and a home
that breaks it can stall DAT in for good.

Credits and link handshake
--------------------------

A sender spends one credit per flit and sends nothing without one. The receiver
advertises its depth once the link is up, one credit a cycle, and then returns
one credit for every entry that leaves its buffer. While the link is down,
arriving flits are dropped and no credit is returned.

============ ======================= ============================================
link         receiver                credits
============ ======================= ============================================
REQ          home                    the home's choice, at least enough for 0.8
                                     flits a cycle (H9)
SNP          cache                   ``Cfg.SnpInDepth``
RSP out      home                    the home's choice
RSP in       cache                   ``Cfg.RspInDepth``
DAT out      home                    the home's choice
DAT in       cache                   ``Cfg.DatInDepth``
============ ======================= ============================================

The link is brought up by ``link_req_o`` from the cache and ``link_ack_i`` from
the home.

#. After reset the cache holds ``link_req_o`` low until it has sampled
   ``link_ack_i`` low, then raises it.
#. The home raises ``link_ack_i`` when it is ready to take this cache's
   traffic.
#. With both high, each receiver advertises its credits. The cache sends no REQ
   flit before its first REQ credit, so nothing leaves before ``link_ack_i``
   rises.

A reset of the cache drops ``link_req_o`` at once. The home then ends every
open transaction of this cache, removes it as holder of every line (it reports
every line for which that loses dirty data), discards the cache's flits in its
buffers and in flight, clears its credits for the cache and only then drops
``link_ack_i`` (H10). The cache comes out of reset with every line in I, so no
stale state survives on either side. A core request in the first cycle after
reset is accepted and, if it misses, waits until the link is up.

Cache states
------------

Every line in a way is in one of the five stable states.

===== ========== ========== ======= ================================================
state loads hit  stores hit dirty   leaves by
===== ========== ========== ======= ================================================
I     no         no         no      a read (ReadShared) or store (ReadUnique)
S     yes        no         no      Evict, or a snoop
E     yes        yes (to M) no      Evict, or a snoop
O     yes        no         yes     WriteBack through the victim buffer, or a snoop
M     yes        yes        yes     WriteBack through the victim buffer, or a snoop
===== ========== ========== ======= ================================================

A line is in a transient condition while one of these is open for it. At most
one MSHR and one fill or victim buffer entry exist for a line.

============== ============================ ==========================================
condition      where                        ends with
============== ============================ ==========================================
read wait      MSHR (ReadShared or          CompData, both beats
               ReadUnique), line I
upgrade wait   MSHR (Upgrade), line in S    Comp and the state pipe's write of M,
               or O                         or a snoop that removes the line
converted      MSHR (Upgrade), line I       CompData, both beats
install wait   fill buffer, granted state   the install, which writes the state last
victim         victim buffer (WriteBack),   WbGo and the WbData sent, or WbStale
               line I
clean pin      victim buffer (WriteClean),  WbGo and the WbData sent, or WbStale
               line M or O in its way
owing          way in O or I, or a fill     the SnpData read out into a snoop data
               buffer line                  buffer
============== ============================ ==========================================

A victim or clean pin entry that a snoop has hit is stale. A stale entry sends
no data and waits only for WbStale.

Cache transitions
-----------------

Core side. The table gives what the cache does for an access in each
condition. A store here is the store buffer's drain of one entry.

================= ============== ================ ================== ===============
condition         load           store, AMO, LR   victim, CBO flush  CBO clean
                                                  or inval
================= ============== ================ ================== ===============
I                 ReadShared     ReadUnique       no action          no action
S                 hit            Upgrade          Evict, to I        no action
E                 hit            hit, a store     Evict, to I        no action
                                 makes M
O                 hit            Upgrade          WriteBack, to I    WriteClean
M                 hit            hit              WriteBack, to I    WriteClean
read wait         target         target           never chosen       waits
upgrade wait      hit            target           never chosen       waits
converted         target         target           never chosen       waits
install wait      RETRY          waits            never chosen       waits
victim            RETRY          waits            never chosen       waits
clean pin         hit            hit in M, waits  never chosen       waits
                                 in O
owing, O          hit            Upgrade          never chosen       waits
owing, I          ReadShared     ReadUnique       never chosen       no action
================= ============== ================ ================== ===============

Snoops. The answer depends only on the line's condition at the cache. The
final state goes in SnpResp, and "data" means SnpResp has the data flag set and
SnpData follows on DAT out.

================= ===================== ===================== =====================
condition         SnpShared             SnpUnique             SnpInvalid
================= ===================== ===================== =====================
I, read wait,     I                     I                     I
converted, stale
entry
S                 S                     I                     I
E                 S                     I                     I
O                 O, data               I, data               I
M                 O, data               I, data               I
upgrade wait in S S, upgrade stays      I, converted          I, converted
upgrade wait in O O, data, upgrade      I, data, converted    I, converted
                  stays
install wait      as the stable row of  as the stable row of  I, the install
                  the granted state     the granted state     writes nothing
victim            I, data, entry stale  I, data, entry stale  I, entry stale
clean pin in M    O, data, entry stays  I, data, entry stale  I, entry stale
clean pin in O    O, data, entry stays  I, data, entry stale  I, entry stale
owing             dropped, error        dropped, error        dropped, error
hold window open  waits in the snoop    waits                 waits
on the line       wait slot
================= ===================== ===================== =====================

SnpInvalid drops dirty data without sending it. The home sends it to an O
owner only when another holder upgrades, and that holder's copy is the same
data and becomes M. SnpInvalid never meets M in a correct home, because M has
no other holder that could upgrade, but the table still defines the answer.
Every snoop that is not a protocol error gets exactly one SnpResp. Data for it
comes from a snoop data buffer, or from the victim or fill buffer entry itself,
so the response never waits behind WbData. A snoop that hits a victim answers
with the victim's data and leaves the entry stale.

Two snoops are protocol errors, because a home that keeps H6 never sends them.

* A snoop on a line that is owing, whether its data waits in a way whose tag
  matches (in O, or left in I) or in a fill buffer line.
* A snoop whose ``snp_id`` is that of a snoop whose data is still owed at the
  cache, whatever its line.

The cache drops such a snoop and sets the sticky protocol error bit, as for
any other error (see below). The snoop gets no SnpResp and no data, and no
state changes for it. The earlier snoop is answered as before, and its data
is sent once.

Responses. The cache finds the MSHR or victim buffer entry by ``txn``. A
``txn`` with ``victim`` high and an ``index`` of ``Cfg.NumVictBuf`` or more
names no entry. An arriving flit that the entry does not expect is a protocol
error. The victim, clean pin and stale entry rows hold until the entry takes
its WbGo or WbStale, and the answered entry row holds from then until the
entry frees.

=============== ================== ============== ================= ============ ============
condition       CompData           CompData with  Comp              WbGo         WbStale
                                   error
=============== ================== ============== ================= ============ ============
read wait,      fill buffer with   targets get    grant error       error        error
ReadShared      S or E; CompAck    ERROR; CompAck
read wait,      fill buffer with   as above       grant error       error        error
ReadUnique      E or M; CompAck
converted       fill buffer with   as above       grant error       error        error
                E or M; CompAck
upgrade wait    error, and the     as CompData    write M, then     error        error
                MSHR keeps                        CompAck
                waiting for Comp
victim          error              error          error             WbData from  error
                                                                    the entry;
                                                                    entry frees
clean pin       error              error          error             WbData from  error
                                                                    the way, M
                                                                    to E or O to
                                                                    S; entry
                                                                    frees
stale entry     error              error          error             error        entry frees
                                                                                 after its
                                                                                 SnpData
answered entry  error              error          error             error        error
no entry        error              error          error             error        error
=============== ================== ============== ================= ============ ============

CompAck for CompData leaves once the MSHR has taken both beats, before the
install (for a fill with a store or atomic target, after it, as the ordering
rules below say), and the fill buffer entry answers snoops until the install
has written the state. CompAck for Comp leaves only after the state pipe has
written M, because nothing else holds the grant for a snoop to see.

An MSHR frees at the last beat of its CompData, so its ``txn`` can carry a new
read before the old CompAck has left. A CompAck held for the install is the
exception: its ``txn`` carries nothing new until that CompAck has left.
CompAcks of one ``txn`` leave in order, so the home matches a CompAck to the
oldest transaction on that ``txn`` that has had its CompData or Comp.

A victim buffer line frees as soon as its WbData has left the state pipe, so
its ``txn`` can carry a new WriteBack or WriteClean while the old data beats
are still on DAT out. WbData of one ``txn`` leaves in the order of its WbGos,
so the home gives each WbData beat to the oldest WbGo on that ``txn`` that
still waits for data. A new WriteBack on the ``txn`` must not restart the beat
count of an earlier WbGo.

An error is handled the same way wherever it is found: the flit is dropped,
the sticky protocol error bit is set and an assertion fires in simulation. The
cache then carries on. A CompData dropped in upgrade wait leaves the MSHR
waiting for its Comp, since the line is still held in a way and a correct home
sends CompData for an Upgrade only after the snoop that converts it. A home
that never sends that Comp leaves the upgrade and its targets waiting, as for
any transaction that a faulty home does not finish. A CompData whose grant
does not fit its request and a Comp for an MSHR that waits for CompData are
the exceptions, and the next section gives what happens to them. A CompData
with its error flag set is not a protocol error: its load and atomic targets
get ERROR, store buffer entries waiting on that read are dropped with a sticky
error and its address, nothing is installed and CompAck is still sent. A home
that sets the flag on one beat only breaks the rule that it is equal in both
beats. The cache then takes the whole CompData as flagged, and every target
not yet answered gets ERROR, so no load gets data from the line once the cache
has decided not to install it. Loads already answered from a clean first beat
keep their data.

Grant checks
~~~~~~~~~~~~

The MSHR checks the ``grant`` of every CompData against the request it sent. A
converted upgrade counts as a ReadUnique, whichever op it carried on REQ. Comp
carries no state and always grants M, so it has nothing to check when it
answers an Upgrade.

A grant that does not fit cannot simply be dropped like other unexpected
flits. The home has already changed its directory and will send no second
answer, so dropping the CompData would leave the MSHR and its targets waiting
for good. The cache therefore takes the data, sets the sticky protocol error
bit (``ERR_STATUS.PROTOCOL``) and installs the state in the table below
instead of the grant. We chose each state so that the cache never holds more
than the home can have recorded and never drops dirty data that the home
believes it holds. No simulation assertion fires for a grant error, so that a
testbench can inject one.

=============================== ============== ====== ===========================
request                         grant          error  installed
=============================== ============== ====== ===========================
ReadShared                      S or E         no     as granted
ReadShared                      M              yes    O
ReadUnique or converted upgrade E or M         no     as granted
ReadUnique or converted upgrade S              yes    S
any read                        I, O or unused yes    nothing, as for a fill that
                                                      a snoop has left in I
=============================== ============== ====== ===========================

The reasons are these.

* M to a ReadShared. The home grants M only with dirty data passed from
  another owner, and it lists this cache as the only owner. Installing S or E
  would drop that data on the next snoop or eviction. O keeps the data dirty
  and owned, with no write permission that the cache did not ask for. A store
  to the line then sends an Upgrade, which the home answers with Comp.
* S to a ReadUnique or a converted upgrade. The home lists this cache as a
  sharer, so it may not write. S is installed, and the store and atomic targets
  ask again after the install, find S and send an Upgrade.
* I, O or an unused code. The grant names no state that the home could have
  recorded for this cache, so nothing is installed. The line is not kept, and
  no way can ever write over data that another cache owns.

The state is decided by the grant of the first beat, which the fill buffer
line keeps. A second beat whose grant differs from the first is still taken
as data, and it is a grant error as well. The installed state stays the one
of the first beat.

In every case CompAck is sent as usual, load targets are answered with the
CompData's data, and store and atomic targets are woken when the install pass
ends, as after a correct grant. A woken store or atomic then asks the
state pipe for its line again and is handled as any new request, so no target
waits for an answer that will not come. Grants are not checked when either
beat carries the error flag, since such a CompData installs nothing.

A Comp that reaches an MSHR waiting for CompData (a ReadShared, a ReadUnique,
or an Upgrade already converted) is a grant error too, as long as the MSHR has
taken no beat of the CompData and the fabric port has accepted no beat of it
with the error flag before the Comp's cycle. Dropping it would again leave the
MSHR waiting for good, because the home believes the transaction answered. The
MSHR takes a fill buffer line for it as soon as one is free, ahead of the
first beat of any CompData, and frees. The cache sends CompAck, installs
nothing, answers the load targets with ERROR, since there is no data, and
wakes the store and atomic targets two cycles after it took the line, without
the fill error. A Comp that arrives later is dropped as unexpected. A clean
beat that the fabric port has accepted but the MSHR has not yet taken does not
count, so its CompData is then late in the sense of the next paragraph.

A home that sends the CompData after such a Comp breaks the CompAck rule
below, because its transaction on that ``txn`` was closed by the CompAck.
While the ``txn`` is free, or still held by the MSHR that took the Comp, the
beats are dropped as unexpected flits. Once the MSHR has been given a new
read, the cache takes them as that read's answer and cannot tell the fault.

Every CompData with a grant error sets the protocol error once, one cycle
after its last beat, and so does every Comp taken as a grant error, one cycle
after it arrives.

Cache ordering rules
--------------------

* Reads and upgrades go on REQ before Evicts, except that a read whose line
  matches a queued Evict waits until that Evict has been sent. The home would
  otherwise take the read while it still lists the cache as holder, and the
  late Evict would then drop a live holder.
* A line with an open Upgrade is never chosen as a victim, nor taken by a CBO
  or the flush walker, until Comp has been written or a snoop has removed it.
  Otherwise Comp grants M to a way that no longer holds the data.
* A fill whose targets include a store buffer entry or the atomic unit when
  its last beat arrives sends its CompAck only after the install, as for
  Comp. A CompData with the error flag installs nothing and is not held. That install grants the waiting store or atomic and locks the line in
  the same state pipe pass (see the chapter "State pipe", section "Install
  grant"), so the snoop of the next transaction on the line, which the home
  sends only after the CompAck, finds the line locked and waits for the
  write. With the CompAck sent first, that snoop could take the line from the
  fill buffer before the install, and a store under contention could lose its
  line on every try.
* No read, upgrade or CBO is sent for a line that has a victim, clean pin or
  fill buffer entry. A load that finds a victim or fill entry gets RETRY, and a
  store that needs an upgrade waits.
* A way that owes snoop data is never a victim and cannot be written. In O it
  still serves loads. In I it is invalid for loads, and a new miss on the line
  may go out, since the home holds that read until the data has arrived.
* A snoop on a line in a hold window or under a store lock waits in the snoop
  wait slot, and no new lock or window opens while any snoop waits. An SC with a
  valid reservation is the exception: it takes its lock on the held line even
  while the snoop waits, writes, and closes the window. Without it the SC waits
  for the snoop, the snoop waits for the window, and neither moves.
* Snoops to different lines may be answered in any order.

Home obligations
----------------

The home keeps, per line, a directory entry with a holder state per cache
(none, shared, owner) and a busy flag. An owner holds the line in E, M or O.
The home cannot tell E from M, and after a WriteClean its owner may be clean.

* H1. Transactions on one line are serialized. A line is busy from accepting a
  read or upgrade until its CompAck, and from accepting a WriteBack or
  WriteClean that gets WbGo until its WbData. WbStale does not make it busy.
* H2. The home sends no snoop for a line to a cache whose own transaction on
  that line is open. A snoop that finds an MSHR for its line is therefore for an
  earlier transaction.
* H3. Requests from one cache for one line are taken in arrival order, and an
  Evict waits while its line is busy like any other request. The Evict is then
  applied after the snoop answers of the busy transaction, so a holder that
  answered S and then evicted is not listed again. A busy line never holds up a
  request for another line, so the home parks waiting requests, Evicts
  included, and keeps taking flits from REQ.
* H4. Evict has no reply. An Evict from a cache that is not a holder is
  ignored.
* H5. The home always sinks RSP and DAT flits. SnpData may arrive before its
  SnpResp, and the home keeps it until the response is in.
* H6. The home never has two snoops open for one line at one cache, and it
  never sends a ``snp_id`` to a cache while the snoop that last carried it
  there is open. A snoop is complete when its SnpResp and, if flagged, both
  beats of its SnpData have arrived, and it stays open across a drop of the
  link's acknowledge until then.
* H7. Grants, given when every snoop of the transaction is complete:

  ============================ ================================== ===============================
  request                      snoops                             answer
  ============================ ================================== ===============================
  ReadShared                   SnpShared to the owner, if any     S with the owner's data if it
                                                                  kept O; otherwise from memory,
                                                                  E if no other holder is left,
                                                                  else S
  ReadUnique                   SnpUnique to the owner, SnpInvalid M with the owner's data if it
                               to every sharer                    passed it, else E from memory
  Upgrade from a holder        SnpInvalid to every other holder   Comp, which grants M
  Upgrade from a non-holder    as ReadUnique                      as ReadUnique, on CompData
  WriteBack, WriteClean        none                               WbGo if the sender is the
                                                                  owner, else WbStale
  Evict                        none                               none, the sender is removed
  ============================ ================================== ===============================

* H8. Data that an owner passed with SnpResp I (from its way or its victim
  buffer) is written to memory unless the requester takes it in M. This covers
  a ReadShared whose SnpShared hit a dirty victim. WbData is written to memory.
  After a WriteBack the sender is removed, and after a WriteClean it stays
  owner.
* H9. The home advertises at least as many REQ credits as its own loop needs
  for 0.8 flits a cycle.
* H10. When ``link_req_o`` falls, the home ends the cache's transactions, drops
  it as holder of every line and reports lost dirty data, discards its flits and
  clears its credits, then drops ``link_ack_i``.

A CompData with the error flag is sent only for data read from memory, and it
grants nothing: the requester is not recorded as holder. Data passed by an
owner is never answered with an error.

Races
-----

These cases are where two transactions meet on one line. Each is settled by
the tables above. We list them because each is a directed test.

* Upgrade from O meets SnpShared. The cache answers O with data, and the
  upgrade stays. The home later sees a holder and answers Comp.
* Upgrade from O or S meets SnpUnique or SnpInvalid. The cache answers I (with
  data from O under SnpUnique) and the MSHR becomes a read-unique. The home
  later sees a non-holder and answers with CompData, M if the new owner passed
  dirty data.
* WriteBack meets a snoop. The victim answers I, with data unless SnpInvalid,
  and turns stale. The home no longer lists the cache as owner and answers the
  WriteBack with WbStale.
* WriteClean meets a snoop. SnpShared leaves the line in O and the entry live,
  so WbGo later reads the way and turns O into S. SnpUnique or SnpInvalid
  removes the line and makes the entry stale, and the home answers WbStale.
* A store meets a WriteClean after WbGo. Once WbGo has read the way, the line
  is E (from M) and may be written again while the WbData is still on DAT out.
  Memory then holds older data than the line, which is correct because the line
  is M again.
* Evict meets a snoop. The home snoops a cache whose Evict is still in flight.
  The line is already I, so the cache answers I without data, and the home
  ignores the Evict when it arrives.
* A snoop meets a new read. The snoop above is still in flight when the cache
  misses on the line again, so it finds the MSHR of the new read. The cache
  answers I without data, and the home takes the Evict and then the read once
  the transaction that sent the snoop has ended.
* A snoop meets a fill. The fill buffer entry answers for its granted state,
  and the install writes the state the snoop left (nothing if I). Data owed
  from the entry is read out of the entry itself, and the install waits until
  it has gone.
* A snoop owes data and no snoop data buffer line is free, or an older owed
  line waits for one. The cache answers at once and marks the way as owing,
  and the data follows within the bound of the state pipe chapter, section
  "Owed data". Under SnpShared the line stays O, which no store can write, so
  the owed data cannot change. The home holds the line busy until the data
  arrives, so no later request of any cache on the line is answered before
  it.

Model findings
--------------

The message-level Murphi model in ``model/`` checks these rules with no error
found at two caches and two lines, the size that ``make model`` runs. At
three caches and two lines its search finds no error either (``make
model-protocol3``), but it takes longer than five minutes and rumur cannot
complete its liveness pass there, so that target checks the invariants and
deadlock only and is not part of ``make model``. Each rule the model depends on has a switch at the
top of the model. With one switch turned off, the model finds the failure
given in the table at two and at three caches, with two lines each. Every row
has a directed test, named as in the test lists. A ``top_*_`` test runs in both
builds.

=================================== ================== ===================================================
test                                switch             failure found with the rule taken out
=================================== ================== ===================================================
``fab_evict_order_seed1``           ``EvictFirst``     A read overtakes the queued Evict of its line. The
                                                       home takes a read from a cache it still lists as
                                                       holder. Granting it would let the late Evict drop
                                                       a live holder.
``top_*_upgrade_line_not_victim``   ``UpgradePin``     The line, left in S by another cache's SnpShared,
                                                       is evicted while its Upgrade waits behind the busy
                                                       line. Comp then arrives for a line in I.
``coh_amo_sc_snoop``                ``ScPastSnoop``    LR, the SC issued, a SnpShared parked on the held
                                                       line. The SC waits for the snoop and the snoop for
                                                       the window: deadlock.
``top_*_comp_then_snoop_busy``      ``AckAfterWrite``  An upgrade from S sends CompAck on Comp and writes
                                                       M later. A SnpInvalid has already dropped the O
                                                       owner's data, the next SnpUnique finds S and
                                                       answers I without data, and the dirty data is
                                                       lost.
``top_*_snpresp_after_evict``       ``EvictWaitsBusy`` The home applies an Evict on a busy line. The
                                                       cache answers SnpShared with S and evicts, the
                                                       Evict lands before the SnpResp, and the SnpResp
                                                       lists the cache again. Its next read comes from a
                                                       listed holder.
``top_*_readshared_hits_victim``    ``PassedToMemory`` A SnpShared for a ReadShared hits a dirty victim,
                                                       and the home keeps the passed data out of memory.
                                                       The requester gets E with stale data.
``coh_fill_buffer_snoop``           ``SnoopFill``      Snoops look only at the ways. A fill of E waiting
                                                       install answers a SnpUnique with I, and the home
                                                       drops a cache that still holds the line.
``top_*_upgrade_snoop_converts``    ``ConvertUpgrade`` A snoop removes a line with an open Upgrade and the
                                                       MSHR still waits for Comp. The home answers the
                                                       non-holder with CompData, which the MSHR cannot
                                                       take.
``coh_amo_clean_stale``             ``StaleCleanPin``  A SnpUnique takes a line with an open WriteClean
                                                       and the entry stays live. WbStale then arrives for
                                                       a live entry.
=================================== ================== ===================================================

One counterexample came from the complete rule set, on the model's own data
check. A line written after the WbGo of its WriteClean is newer than the
WbData still in flight. The protocol is right here (the line is M again), and
the check now accepts an older WbData for a WriteClean. The directed test is
``coh_writeclean_then_store``, in which a store is granted and written while
the WbData is held on DAT out.

The races listed above have directed tests too:

=========================================== ====================================
race                                        test
=========================================== ====================================
Upgrade from O meets SnpShared              ``coh_upgrade_from_o_snpshared``
Upgrade from S meets SnpInvalid             ``top_*_upgrade_snoop_converts``
Upgrade from S or O meets SnpUnique         ``coh_upgrade_convert``,
                                            ``top_*_upgrade_o_snpunique``
WriteBack meets a snoop                     ``coh_victim_snoop``,
                                            ``top_*_snoop_hits_queued_victim``
WriteClean meets SnpShared                  ``coh_amo_clean_shared``
WriteClean meets SnpUnique                  ``coh_amo_clean_stale``
a store meets a WriteClean after WbGo       ``coh_writeclean_then_store``
Evict meets a snoop                         ``coh_evict_in_flight_snoop``
a snoop meets a fill                        ``coh_fill_buffer_snoop``
a snoop meets a read waiting for CompData   ``top_*_read_wait_snoop``
a SnpShared owes data, the line stays O     ``coh_owed_data``
a SnpUnique owes data, the way is left I    ``coh_snoop_owes_data_in_i``
SnpData reaches the home before its SnpResp ``top_*_snpdata_before_snpresp``
CompData with the error flag                ``top_*_compdata_error``
=========================================== ====================================

In ``top_*_snpdata_before_snpresp`` the home model reads no RSP out flit until
both SnpData beats have arrived, so it must keep the data until the response
is read.
