Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. Each finding below comes with the case that fails,
and the plan was changed to fix it. Findings R15 to R20 come from a second
review of the plan, R21 to R32 from the review of the install grant, the
bounded line locks, the grant checks and the owed data bound (chapter "State
pipe", sections "Install grant", "Line locks" and "Owed data", and chapter
"Fabric protocol", section "Grant checks"), R33 to R39 from the review of the
registered store buffer results (chapter "Microarchitecture", section "Store
buffer", and chapter "State pipe", sections "Install grant", "Line locks" and
"Model"), R40 from the top-level grant tests, R41 to R47 from the review of
the registered kill (chapter "Microarchitecture", section "Kill in the
MSHRs"), R48 to R58 from the review of the owed data slot per snoop id
and of the fill error report (chapter "State pipe", section "Owed data", and
chapter "Microarchitecture", section "Fill errors in the MSHRs"), and R59
from the top-level tests of a drop of the link. In R33 to
R39 the cycle t is the T1 grant, so the result is on ``res_i`` in t+1 and in
the store buffer's result register in t+2. In R41 to R47 the cycle t is the
cycle of the kill on ``ld_kill_valid_i``. The last
column names the tests and model runs that cover the case. ``make model``
covers a finding when its model checks the rule. Where a switch is named, the
model with that rule switched off finds the failing case (see the chapters
"Fabric protocol", section "Model findings", and "State pipe", section
"Counterexamples"). Tests named ``top_*`` run in the top-level testbench in
both builds, and names starting with ``coh_``, ``mshr_``, ``fab_`` or
``st_buf_`` are unit tests. None of the named tests is listed as a known
failure.

.. list-table::
   :header-rows: 1
   :widths: 5 37 7 33 18

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A store to an M line is granted in T1 while a SnpUnique for that line
       is already past T0. The snoop reads the bank before the store's
       read-modify-write lands and sends old data, and the store then lands
       in a way that is I. An install that picks the line as its victim does
       the same.
     - high
     - T1 locks the line when it grants a store, until the bank write has
       landed. Snoops, victim choice, CBOs and the flush walker skip a locked
       line.
     - ``make model`` (state pipe model, switch ``LockLine``). Unit tests
       ``coh_lock_wait``, ``coh_store_snoop_race`` and
       ``coh_store_victim_lock``. ``top_*_store_meets_snpunique`` (the snoop
       from 4 cycles before to 15 cycles after the store) and
       ``top_*_install_meets_store_lock``.
   * - R2
     - Between a line's last beat and its install, a load to the line misses
       the tags, finds no MSHR and sends a second ReadShared, so two ways end
       up holding the line.
     - high
     - The S2 compare and MSHR allocation include the fill buffer. A match
       gets RETRY until the install has written the state.
     - ``top_*_fill_window_load``, ``top_*_snoop_hits_fill_buffer``, and the
       home model's one-read-per-line check in every top-level test.
   * - R3
     - With a committed store to the word in the store buffer, a load
       mispredicts its way and S3 returns the correct way's data without the
       store's bytes.
     - high
     - S2 registers the forwarded bytes and mask, and S3 merges them.
     - ``top_*_mispredict_forward``, which holds a store's Upgrade so the
       store stays in the store buffer while loads to its word hit, with
       ``WP_EN`` 0 and with the micro-tag trained to another way. It fails
       when no load on the 4-cycle path met the store's bytes.
       ``top_*_stores_random`` checks every load against the reference
       model, forwarded bytes included.
   * - R4
     - An LR opens its hold window, a SnpUnique to the line waits at T0 with
       top priority, and the SC queues behind it. The window runs out and the
       SC fails. Two cores doing this livelock.
     - high
     - A snoop that meets a locked or held line moves to a snoop wait slot,
       and T0 keeps admitting other operations, so the SC can close the
       window.
     - ``make model`` (state pipe model, switch ``HoldLine``).
       ``top_*_lr_sc_contend``, in
       which a peer runs its own LR/SC loop on the same lock and each loop must
       end within 5,000 cycles, and ``top_*_lr_sc_snoop`` (SC after a snoop,
       inside and after the window). Unit test ``coh_amo_sc_snoop`` (an SC
       admitted while a snoop waits on its held line).
   * - R5
     - Comp for an Upgrade arrives and CompAck leaves at once while the
       write of M still waits at T0. A snoop for another requester is then
       answered from S without data, so dirty data is lost or two writers
       exist.
     - high
     - CompAck for a Comp is sent only after the state pipe has written M.
     - ``make model`` (protocol model, switch ``AckAfterWrite``).
       ``top_*_comp_then_snoop_busy``.
   * - R6
     - The cache is reset with every MSHR busy while the home runs on. Old
       CompData matches new MSHRs, the home keeps lines busy for ever,
       credits are lost, and dirty lines are reported as I.
     - high
     - Reset drops the link handshake. The home ends the cache's
       transactions, removes it as holder, discards its flits and clears its
       credits before it drops the acknowledge. Traffic restarts after a new
       handshake.
     - ``top_*_reset_busy``, ``top_*_reset_busy_short``, ``top_*_link_reset``,
       and ``top_*_stores_reset`` and ``top_*_stores_reset_short``, which reset
       the cache in the middle of store traffic.
   * - R7
     - A request stalled in S1 is killed while its PA beat waits in the PA
       buffer or has not arrived. The next request pairs with the stale PA and
       returns the wrong line, or a stale cancel removes it.
     - high
     - The kill acts on both inputs of the join. A request killed before its
       PA arrived leaves an anti-token that absorbs exactly one PA beat or
       cancel.
     - ``top_*_kill_sweep``, ``top_*_kill_sweep_cancel``, ``top_*_kill``.
   * - R8
     - With DAT out held, two dirty snoops fill both snoop data buffer lines.
       The next snoop cannot enter T0 because it may need data, and every
       later snoop waits past 32 cycles. A stopped notice channel and chained
       LR windows do the same.
     - high
     - A snoop reserves only an RSP slot and a notice slot. Owed data stays
       in its way, marked as owing, until a buffer line frees. A full notice
       queue collapses into one all-lines notice. No lock or window opens
       while a snoop waits.
     - ``top_*_snoop_bound``, ``top_*_dirty_snoop_bound`` and
       ``top_*_dirty_snoops_starved``, unit tests ``coh_owed_data``,
       ``coh_many_owed_lines`` (a snoop for each of the 64 snoop ids) and
       ``coh_notice_overflow``. ``top_*_lr_chain_snoops`` issues LRs back to
       back on one line and to other lines every few cycles, with snoops to
       the line, and checks every answer against 32 cycles.
   * - R9
     - A CBO clean sends WriteClean and leaves the line in the array. The line
       is evicted before WbGo, so the data is gone at WbGo, the home keeps the
       line busy and a WriteBack behind it hangs.
     - high
     - WriteClean takes a victim buffer entry that pins its way until WbGo or
       WbStale. A snoop that takes the line first marks the entry stale.
     - ``make model`` (protocol model, switch ``StaleCleanPin``) for the
       snoop that makes the entry stale. ``top_*_cbo_clean_pin`` (CBO clean of M and O lines
       with WbGo held, then conflict misses to the set, a flush-all and a
       snoop before WbGo). Unit tests ``coh_amo_clean_pinned`` and
       ``coh_amo_clean_stale``.
   * - R10
     - Flush-all starts with a miss in flight. The fill installs after the
       walker has passed its set, and the busy bit clears with the line valid
       and possibly dirty.
     - medium
     - The walk starts only when the store buffer, the pipes, the MSHRs and
       the fill buffer are empty.
     - ``top_*_flush_all`` (flush-all started with loads, store misses and
       an AMO in flight; every line I at the home at the end, one ``EvnMaint``
       notice per line that left) and the flush-alls of
       ``top_*_amo_random_*``.
   * - R11
     - At the streaming rate DAT in carries 0.744 beats a cycle, but two
       receive entries on a four-to-five-cycle credit loop give only 0.4 to
       0.5. The home's REQ buffer has the same limit.
     - high
     - DAT in has at least four receive entries (six are built), and the home
       advertises enough REQ credits for 0.8 flits a cycle. The README counts
       each credit loop stage by stage.
     - ``top_*_stream``, ``fab_dat_tput``.
   * - R12
     - Two installs to one set enter T0 in consecutive cycles. The second
       reads the row before the first writes it, then writes back its stale
       row, which restores the old victim's tag under the new state.
     - high
     - T0 issues no read in a cycle in which T2 writes a row, and an
       operation in T1 on the set of the one in T2 returns to T0 and reads
       again.
     - ``make model`` (state pipe model, switches ``RowStall`` and
       ``SameSetReturn``).
       Unit test ``coh_same_set``. ``top_*_same_set_stream``,
       ``top_*_same_set_snoop_flood`` and ``top_*_same_set_stores``.
   * - R13
     - The MSHR loop was counted as 43 cycles, but a tag write that steals the
       S1 read or a registered hand-off to REQ adds one or two, giving 0.356
       fills a cycle against 0.36.
     - medium
     - A pending-miss queue beside the MSHRs takes a freed entry at once and
       sends its read the next cycle, without the load pipes. Reads go before
       Evicts on REQ.
     - ``top_*_stream``, ``mshr_stream_large``, ``mshr_stream_small``.
   * - R14
     - Under full-width traffic a bank-conflict loser and the load behind it
       answer a cycle late, so a latency taken from that run shows predicted
       hits at 4 cycles.
     - low
     - S2 replay reads have fixed bank priority. The 3 and 4 cycle figures are
       measured on loads with no conflict, and the README gives the
       distribution under full traffic.
     - ``top_*_hits``.
   * - R15
     - A read of a line overtakes the queued Evict of that same line on REQ.
       The home grants the read, then takes the late Evict as this cache
       leaving and drops a holder that is live.
     - high
     - REQ holds a read whose line matches a queued Evict until that Evict
       has been sent.
     - ``make model`` (protocol model, switch ``EvictFirst``).
       ``top_*_evict_then_read_same_line``, ``fab_evict_order_seed1``.
   * - R16
     - A line waiting for its Upgrade's Comp is chosen as a victim and
       replaced by an install. Comp then grants M to a cache that holds no
       data.
     - high
     - A line with an open Upgrade is never a victim, and neither a CBO nor
       the flush walker takes it, until Comp has been written or a snoop has
       removed the line.
     - ``make model`` (protocol model, switch ``UpgradePin``). Unit test
       ``coh_upgrade_not_victim``. ``top_*_upgrade_line_not_victim``, in
       which the home holds the Comp while misses fill every way of the set.
   * - R17
     - Two misses to one line both wait in the pending-miss queue and each
       takes an MSHR, so the line is fetched twice.
     - high
     - The MSHR compare includes queued misses. A later access joins the
       queued entry, or gets RETRY when its targets are full.
     - ``top_*_queued_same_line``.
   * - R18
     - A line left in O by a SnpShared still owes its snoop data. A load to
       it is treated as a miss and reads stale data from memory.
     - high
     - A way left in O while owing data still hits for loads. Only a way left
       in I is invalid.
     - ``make model`` (protocol model), whose check that every valid copy is
       the latest includes a way owing data in O. Unit test
       ``coh_owed_data`` checks that a SnpShared leaves an owing way valid.
       ``top_*_owing_o_load`` loads every word of such a line while its way
       still owes, with REQ and DAT out starved, and checks that each load
       hits and returns the line's current data.
   * - R19
     - A snoop waits on an LR hold window, and since no lock opens while a
       snoop waits, every SC fails and the cores livelock.
     - high
     - An SC with a valid reservation takes its lock on the held line even
       while a snoop waits. This delays the snoop by the SC's lock, whose
       bound is given in the chapter "State pipe", section "Line locks".
     - ``make model`` (protocol model, switch ``ScPastSnoop``).
       ``top_*_lr_sc_snoop`` (an SC inside the hold window with a SnpUnique
       waiting) and unit test ``coh_amo_sc_snoop``.
   * - R20
     - After a short reset of the cache alone, the acknowledge of the old
       link is still high and is taken for a new one, so traffic starts while
       the home is still tearing down.
     - high
     - After reset the link request stays low until the acknowledge has been
       sampled low.
     - ``top_*_link_reset``, ``top_*_reset_busy_short``, ``fab_reset_seed1``.
   * - R21
     - A store or atomic woken by the install of its Upgrade or ReadUnique
       asks the state pipe again, and a snoop of a peer's ReadUnique takes the
       line before the store's T1. Under contention this repeats without end.
     - high
     - The install grants the waiting store entry or atomic in the same pass
       and locks the line. A fill with such a target sends its CompAck only
       after the install, so the home snoops the line only after the lock is
       shown. One store lock slot is kept for the grant while an entry waits.
     - Unit tests ``coh_install_grant`` (a snoop on each of 15 cycles around
       the install, for stores, LR and writing atomics) and
       ``st_buf_install_grant``. ``top_*_lr_sc_contend``.
   * - R22
     - A CompData with the error flag for a fill with a store target installs
       nothing, so a CompAck held until the install never leaves, and the
       home keeps the line busy for good.
     - high
     - Only a fill without the error flag holds its CompAck.
     - ``top_*_store_lost``, whose directed test waits for the home to be
       idle and fails on a read left without its CompAck.
   * - R23
     - A woken store joins a new ReadShared of a load each time it asks,
       because a peer keeps invalidating the line, and it is never granted.
     - high
     - A second pass that installs S or O for a line with a waiting store or
       atomic sends that target's Upgrade in the same pass. The MSHRs leave
       the installing line out of the compare in that cycle.
     - Unit test ``coh_install_grant`` (fills in S, and fills a snoop left
       in S or O before the install, then the Upgrade's own grant).
   * - R24
     - A registered room signal lets a second install grant be admitted in
       the cycle after the first one's T2, before its slot is counted, and
       three grants then need the two store lock slots.
     - medium
     - ``st_inst_room_i`` is decoded from the store buffer's registers in the
       same cycle, and the T0 guard covers the pass up to its T2.
     - Unit tests ``coh_install_room`` and ``st_buf_install_grant``, which
       compares ``inst_room_o`` with the model in every cycle.
   * - R25
     - A snoop waits on an LR hold window. An operation on the same set sends
       the SC back from T1 in the window's last cycle, the replayed SC is
       still granted, and the snoop then waits for its lock and a few T0
       cycles. With ``LR_HOLD`` at 16 the answer takes 35 cycles.
     - high
     - ``LR_HOLD`` is limited to 12 cycles, its reset value, and the snoop
       budget in "Line locks" counts the SC's return and the T0 cycles after
       the wake (``LR_HOLD`` + 19 at most).
     - ``top_*_lock_bank_saturation`` (snoops behind an LR window and SC with
       the bank saturated, bound 25) and ``top_*_lr_chain_snoops``, both at
       ``LR_HOLD`` 12.
   * - R26
     - Two partial-word stores granted back to back hold a bank for 4
       cycles, so a load meeting them answers later than the interface
       chapter said.
     - low
     - The interface chapter gives the worst load delay behind store and
       atomic accesses.
     - Unit test ``st_buf_busy_bank``, which checks the store port's longest
       run.
   * - R27
     - With the locked accesses first, mispredict replays still outrank the
       line port, and pipe 0's replay outranks pipe 1's, with no limit. A
       stream of replays on one bank (every hit with ``CONTROL.WP_EN`` 0)
       starves the line port, so fills, victim and owed reads never happen.
     - high
     - A replay, S1 read or line port request is raised above the unraised
       requesters after 3 refusals in a row, and replays alternate between
       the pipes. "Line locks" gives each requester's longest wait.
     - Unit tests ``st_buf_replay_flood`` and ``st_buf_busy_bank`` with a
       model of the ranks, and the assertions on each requester's wait.
   * - R28
     - The owed data bound held only over runs in which the line port was
       never refused, so one store every 20 cycles restarted it, and its
       assertion with it.
     - medium
     - The bound is ``OwedBound`` plus the refused line port requests and
       stopped DAT out beats in the interval, and the assertion adds them.
     - Unit tests ``coh_owed_bound`` and ``coh_small_owed_bound`` (a store
       stream and DAT out stops), ``top_*_owed_data_bound``.
   * - R29
     - The two beats of a CompData carry different grants, and the text did
       not say which one is installed or whether the second beat is taken.
     - medium
     - The first beat decides. A second beat with another grant is taken as
       data and flagged as a protocol error.
     - Unit tests ``mshr_grant_large`` and ``mshr_grant_small``, and
       ``top_*_grant_beats_differ``, whose second beats carry S, E, M, I or
       an unused code after another first grant.
   * - R30
     - A Comp that reaches an MSHR waiting for CompData is dropped, and the
       MSHR and its targets wait for good.
     - medium
     - Such a Comp is taken as a grant error. CompAck is sent, nothing is
       installed, loads get ERROR and stores and the atomic are woken.
     - Unit tests ``mshr_grant_*`` and ``mshr_proto_large`` and ``mshr_proto_small`` (late CompData beats
       after such a Comp are dropped), and ``top_*_grant_comp_early`` for a
       load's, a store's, an AMO's and a converted upgrade's read.
   * - R31
     - A grant error is not a dropped flit, so nothing raised the protocol
       error pulse that sets ``ERR_STATUS.PROTOCOL``.
     - low
     - The MSHRs pulse the protocol error once per CompData or Comp with a
       grant error.
     - Unit tests ``mshr_grant_*`` (the pulse checked in every cycle) and
       ``top_*_grant_m_to_readshared``, ``top_*_grant_s_to_readunique`` and
       ``top_*_grant_s_to_converted`` (the register read).
   * - R32
     - An Upgrade converted before it is sent goes out as a read with no rule
       for its ``crit_beat``.
     - low
     - ``crit_beat`` is the first target's beat only when that target is a
       load, and zero otherwise.
     - Assertion ``a_crit_load_only`` in every test, unit tests
       ``mshr_grant_*``.
   * - R33
     - Store A is granted in t and op B is in T1 in t+1. In t+2 A's StGrant
       is in the result register and B's result is on ``res_i``. If B's
       result wrote the slot that A's grant is taking, the slot would show
       B's line and way from t+3, a snoop on A's line would pass the lock
       and A's write would land at B's row.
     - high
     - The RTL already wrote a result into the slot after the tail when the
       register holds an StGrant, and the tail moves at the end of that
       cycle. The chapter now says so. The assertions
       ``a_result_slot_unlocked``, ``a_result_slot_next`` and ``a_lock_held``
       of ``gl_st_buf_rmw`` check that no result writes a slot shown locked,
       from its flops or the register.
     - The three assertions in every test, with ``st_buf_grant_race``,
       ``st_buf_locks``, ``st_buf_small_locks``, ``st_buf_random_seed1`` to
       ``st_buf_random_seed3``, ``top_*_stores_random`` and
       ``top_*_lock_bank_saturation``.
   * - R34
     - An install grant for W1 is in the result register, W2 still waits,
       and no op or lock is counted. If the register were not counted, an op
       and a second install pass would be admitted in that cycle, giving
       three grants for two slots.
     - medium
     - The RTL already counted the registered install grant. Both chapters
       now list what counts as reserved (ops whose result is not taken,
       filled slots, an install grant in the result register) and say that
       an entry counts as waiting from the cycle its StWait is in the
       register.
     - ``st_buf_install_grant`` and ``st_buf_small_install_grant``, whose
       testbench compares ``inst_room_o`` with its model in every cycle,
       ``coh_install_room`` and ``coh_small_install_room``, and the
       assertions ``a_install_slot`` and ``a_slot_reserved``.
   * - R35
     - The state pipe chapter and the model notes said that the store copy
       of ``make model`` shows a lock of 3 cycles, and gave the wall times of
       ``make model`` from before its lock went to 4 cycles.
     - medium
     - The size table, the run table and the notes now say that both copies
       of ``make model`` show a lock of 4 cycles and the whole model 3. The
       model is unchanged.
     - ``make model``, whose SnpShared and SnpUnique copies both run with a
       lock of 4 cycles and find no error, and ``make
       model-state-pipe-full``, which runs the whole model with 3.
   * - R36
     - A store that arrives in the cycle of ``wake_err_i`` for its line's
       waiting entry merges into that entry, and is dropped with it in the
       next cycle, one cycle later than before the results were registered.
       The text did not say which cycle counts.
     - medium
     - The microarchitecture chapter now says that such a store is lost.
       Merging is not blocked. The error wake now follows the fabric port's
       report of the flagged beat, so such a store transfers at most 2 cycles
       after the last beat, inside the bound of the interface chapter (a
       store that transfers 3 or more cycles after the last beat is not
       dropped by that CompData). The reference model accepts drops of
       stores only within that bound.
     - ``st_buf_wait_error``, whose testbench now sends error wakes for
       lines with a store presented, requires a store that merges in the
       cycle of its entry's error wake and counts it lost in its model, and
       ``top_*_stores_fill_error_s201``.
   * - R37
     - The reason why a store port run lasts at most 4 cycles counted only
       ops. An install grant can take the freed slot one cycle sooner.
     - low
     - The reason now covers a third grant of either kind. The install
       grant's first access comes in f+4 and the second store writes in f+1
       at the latest, so the bound of 4 cycles stands.
     - ``st_buf_busy_bank``, ``st_buf_install_grant`` and the small builds'
       tests, whose testbench checks every store port run.
   * - R38
     - A store op admitted in x while ``snp_wait_o`` is low is granted in
       x+1 after a snoop has started to wait, which the rule "open no new
       lock while ``snp_wait_o`` is high" did not allow.
     - low
     - The rules now say that T0 admits no store op while ``snp_wait_o`` is
       high, and that such a grant is on another line than the snoop's.
     - ``coh_store_snoop_wait``, ``coh_store_snoop_race`` and
       ``top_*_lock_bank_saturation``, with the admission assertions of
       ``gl_coh_result`` and ``gl_coh_admit``.
   * - R39
     - "Stalls" said that the store buffer registers its lock, and the two
       chapters named the same ports differently.
     - low
     - The text now says that the result is registered, and one sentence
       maps the store buffer's port names to those of the state pipe and the
       MSHRs. The assertions ``a_res_wake_apart`` and ``a_wake_ungranted``
       of ``gl_st_buf`` check that the wake register names no entry whose
       result is in the register, except with a StWait, and no entry with a
       registered grant.
     - Both assertions in every ``st_buf_*`` and ``top_*`` test.
   * - R40
     - The chapters gave the error flag as equal in both beats and answered
       every live target of a flagged CompData with ERROR, but did not say
       what the cache does when a home flags one beat only. The loads of the
       clean beat were answered with its data after the notice that the line
       was not installed.
     - medium
     - The protocol chapter now takes such a CompData as flagged. Once its
       last beat is in, both halves of the fill buffer line are failed, so
       every target not yet answered gets ERROR. Loads answered from a clean
       first beat keep their data.
     - ``top_*_grant_error_one_beat``, whose home flags either beat, and the
       ``mshr_*`` tests, whose testbench flags beats one at a time and
       expects ERROR for every answer picked after the last beat.
   * - R41
     - A list is written into a slot in t+1 (an allocation, a queue entry,
       the queue head moving into an MSHR, or a first beat or a read
       answered by Comp into a fill buffer line that was free) while the registered kill
       still marks the old target of that slot. The new live load is marked
       dead and never answered.
     - high
     - Every write of a target slot in t+1 takes precedence over the marks,
       and a list that moves in t+1 carries the marks of its own registered
       targets.
     - ``mshr_kill_*``, ``mshr_random_*`` and ``mshr_notice_*``, whose
       testbench fails a load that is accepted and never answered, and
       ``top_*_kill``. ``top_*_kill_at_beat`` sends a miss to another line
       that reaches S2 in the cycle after the kill, and
       ``top_*_kill_merge_first_beat`` kills a target that merges in the
       cycle of the first beat. Both fail when a live load beside the killed
       one is not answered.
   * - R42
     - A notice mark in t+1 adds a covered target, still live until the end
       of t+1, to the cover. The target is never answered or killed again,
       so ``notice_hold_o`` stays high and eviction notices never leave.
     - high
     - A mark in t+1 takes only targets that the registered kill does not
       cover, and a dead target never counts in the cover, whatever mark set
       it.
     - ``mshr_kill_*`` and ``mshr_notice_*``, which check ``notice_hold_o``
       and the second mark in every cycle and count marks in the cycle after
       a kill. At the top level ``top_*_kill_notice_snoop`` and
       ``top_*_kill_notice_replace`` kill the waiting loads in every cycle
       around a snoop or an eviction that sends a notice, and
       ``top_*_kill_snoops`` mixes kills and snoops at random. All three
       require every notice within 200 cycles of the last load being
       answered or killed.
   * - R43
     - The rule "from t+1 on, no answer shows an id the kill of t covers"
       fails on legal traffic, because a request in t+1 may reuse a covered
       id or carry a younger one and be answered later.
     - medium
     - The rule is stated for t+1 only, where no load that reuses the id can
       have an answer yet. Answers of covered loads after t+1 are kept off by
       the dead marks.
     - ``a_no_answer_after_kill`` of ``gl_mshr`` in every ``mshr_*`` and
       ``top_*`` test, and the same check in the MSHR testbench.
       ``top_*_kill_reuse_id`` sends the killed id again one or two cycles
       after the kill and requires its answer.
   * - R44
     - A load killed in the cycle of its S2 miss now sends a read, and its
       install can evict another line, clear a reservation or record a fill
       error, where no read was sent before.
     - medium
     - None. The load now behaves as a load killed one cycle after its miss
       did before, which the interface chapter, section "Kill", allows for
       any killed miss. The text says that whether such a read is sent
       depends on the cycle of the kill.
     - ``top_*_kill``, ``top_*_squash`` and ``top_*_kill_sweep``, whose
       reference model accepts a read and install for a killed load,
       ``mshr_kill_*``, which requires loads killed in the cycle their miss
       is accepted, and ``top_*_kill_read_count``, which counts the killed
       loads that send a read and fails one killed before its PA beat.
   * - R45
     - The text did not say whether the cover in t+1 leaves out the covered
       targets in the same cycle. Read the other way, ``notice_hold_o``
       stays high one cycle longer than with a kill applied at once.
     - low
     - In t+1 the cover, ``notice_hold_o`` and the second mark are computed
       without the targets and the answer register that the registered kill
       covers.
     - ``mshr_notice_*`` and ``mshr_kill_*``, which expect the second mark in
       the cycle after the kill of the last covered load, and
       ``top_*_kill_notice_snoop``, which kills every waiting load between a
       snoop's arrival and its SnpResp.
   * - R46
     - A stopped answer drops from ``fill_valid_o`` in t+1 without a
       transfer, against the persistence rule of the chapter's conventions.
     - low
     - The conventions name the fill answer channel as the one exception. A
       shown answer may drop in the cycle after a kill that covers its id.
     - ``a_answer_stable`` of ``gl_mshr_answer`` and ``a_fill_persist`` of
       the load pipe's response buffer in every test.
       ``top_*_kill_younger_fill_lines`` stops the load responses until two
       cycles after some of its kills, so that answers back up into the fill
       buffer, and ``top_*_kill_before_answer`` kills a target in each cycle
       from three before its response to that of the response.
   * - R47
     - The text did not say in which cycle the pipe drops a covered answer
       that it takes in t. Dropped against the kill of a later cycle, the
       answer would reach the core.
     - medium
     - The pipe writes a fill answer into its response buffer in the cycle
       of the transfer and drops it there when the kill of that cycle covers
       its id. The channel description says so.
     - ``a_fill_not_gone`` and ``a_no_rsp_after_kill`` of ``gl_ld_pipe`` in
       every ``top_*`` test, and ``mshr_kill_*``, which counts answers
       transferred in the cycle of their kill. ``top_*_kill_before_answer``
       kills a target from three cycles before its response to the cycle of
       the response, and fails a response of a covered load in the cycle it
       transfers.
   * - R48
     - Both beats of a CompData carry the error flag, so the fabric port
       reports the read twice. Marked failing again, the read would wake its
       store targets a second time, and the store buffer could drop a store
       to another line that took the freed entry in the meantime.
     - high
     - A report for a read that is already failing changes nothing: no
       second store wake and no second ``err_fill_o`` pulse. The store
       buffer also ignores an error wake for an entry that does not wait on
       an MSHR.
     - Assertions in ``gl_mshr`` in every test. ``mshr_fill_error_*``
       counts reads with two flagged beats and checks one ``err_fill_o``
       pulse per failed read. ``top_*_store_after_error_fill``.
   * - R49
     - A faulty home answers an Upgrade that no snoop converted with
       CompData. Dropped, the CompData leaves the MSHR waiting for a Comp
       that may never come.
     - medium
     - None in the design. The flit is dropped with ``PROTOCOL`` set and
       the MSHR keeps waiting for its Comp, like any transaction a faulty
       home does not finish. The protocol chapter's responses table and the
       microarchitecture chapter say so.
     - ``mshr_proto_*`` and ``top_*_compdata_upgrade_wait``, in which the
       real Comp follows and the store is performed.
   * - R50
     - "A beat has arrived" meant a beat accepted at the port for a flagged
       beat and a beat taken by the MSHR for a clean one, so a Comp behind
       a clean beat in the receive buffer had two readings.
     - medium
     - The text now states the rule as built: a Comp is taken as a grant
       error only while the MSHR has taken no beat and the port has
       reported no flagged beat. A clean beat still in the receive buffer
       does not count.
     - ``mshr_proto_*``. The case of a Comp behind a clean beat is listed
       in the README's known issues.
   * - R51
     - The owed data figures of the state pipe chapter came from the design
       with eight owed slots.
     - medium
     - ``coh_owed_bound`` was run again with a slot per snoop id and the
       figures replaced.
     - ``coh_owed_bound``, ``coh_many_owed_lines`` and
       ``top_*_owed_lines_snoop_bound``.
   * - R52
     - The interface row called a snoop on any line with data still owed an
       error, but data already copied to a snoop data buffer or held in a
       victim buffer line is not checked, so such a snoop is answered.
     - medium
     - The row names the owing condition (data still in its way or fill
       buffer line) and says that other breaches of H6 are answered from the
       tables.
     - ``coh_owing_snoop_dropped`` and ``top_*_snoop_owing_line``.
   * - R53
     - Snoop A waits in a wait slot, and a later snoop B with the same id
       passes T1 first and leaves its data owed. A is then dropped, although
       the text said the later snoop is dropped.
     - medium
     - The text says that of two snoops with one id, the one that reaches
       T1 second is dropped, whichever arrived first.
     - ``coh_same_id_wait_slot`` (both builds) parks snoop A on a locked
       line while B, with A's id, passes T1 and owes its data, and checks
       that A is dropped with ``PROTOCOL``. It also sends the plain order,
       back to back and three cycles apart, and a third snoop with the id
       onto a locked line, which is dropped before it waits.
   * - R54
     - The home drops the link while the cache owes data under id 5, ends
       that snoop, and reuses id 5 after the new handshake. The cache drops
       the new snoop, and the old SnpData later arrives under id 5.
     - medium
     - H6 and the interface chapter's "Reset of the home" say that a snoop
       stays open across a drop of the link until its SnpResp and any
       SnpData have arrived, since the cache keeps and sends them.
     - ``top_*_owed_link_drop`` drops the home's link acknowledge while
       four snoops owe data, two of them with their SnpResp still in the
       cache, and requires every answer exactly once after the new
       handshake, the ids kept open by the home until then, and a normal
       answer when each id is used again.
   * - R55
     - Atomics had no bound for a fill error, while loads and stores had.
     - low
     - The interface chapter states that an atomic whose request transfers 2
       or more cycles before the last beat, or later, is never answered
       ERROR by that CompData.
     - ``top_*_amo_after_error_fill`` sends AMOs and LRs from 16 cycles
       before to 12 cycles after the last beat of a failed CompData, with
       the fill buffer free and with it full, and requires an OK answer
       from 2 cycles before the beat on and some ERROR answers before it.
   * - R56
     - "Is performed" and "entries for the line are dropped" promised more
       than the design does, since a later CompData can fail too and only
       entries waiting on the failed read are dropped.
     - low
     - The texts say "is not dropped by that CompData" and "entries waiting
       on that read".
     - ``top_*_store_after_error_fill``.
   * - R57
     - The new RETRY row contradicted a load handed over one cycle after the
       port's report, which still joins the read, and the term "voided read"
       was not defined.
     - low
     - The row refers to the bound, and the term is replaced by "read
       answered by Comp".
     - ``mshr_fill_error_*``.
   * - R58
     - A dropped snoop was still said to clear a reservation, to count
       against the 32-cycle bound and to find its owed slot after reset.
     - low
     - The interface chapter excludes dropped snoops from the reservation
       rule and the bound, and names the owed slots and owing flags in the
       reset list.
     - ``coh_owing_snoop_dropped``, and ``coh_owed_reset`` (both builds),
       which resets the state pipe in 14 rounds with data owed under five
       ids, DAT out held or opening up to 24 cycles before the reset, and
       checks that nothing owed leaves afterwards and that snoops with the
       same ids are answered without ``PROTOCOL``. ``top_*_owed_cache_reset``
       resets the cache with data owed and requires that no answer on an
       old id leaves after the reset. No test checks that a dropped snoop
       leaves the reservation alone.
   * - R59
     - The interface chapter did not say what becomes of inbound flits when
       the home drops ``link_ack_i``. The receive buffers are emptied while
       the link is down, so a snoop still in the SNP receive buffer is never
       answered, and a home that keeps it open waits for good.
     - medium
     - None in the design. The interface chapter, section "Reset of the
       home", states that such flits are discarded and that a home that
       drops the acknowledge without resetting the cache must first have
       every SNP credit back.
     - ``top_*_owed_link_drop`` drops the link only with every SNP credit
       back. No test drops it with a flit in a receive buffer.
