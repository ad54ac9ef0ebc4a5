Interface
=========

``gl_l1d`` is the private L1 data cache of one core. Toward the core it has
one load port per load pipe, a kill input, a channel for committed stores, an
atomic channel, a register channel, eviction notices and two status outputs.
Toward the fabric it has six credit-based links and a link handshake. There
is one clock (``clk_i``, 384 MHz) and one active-low asynchronous reset
(``rst_ni``).

This chapter gives what is seen at those ports. The fabric messages, the line
states and the home's rules are in the chapter "Fabric protocol", and the
order of operations inside the cache in the chapter "State pipe". Every type
named here is in ``gl_pkg``.

Builds
------

The top takes ``parameter gl_cfg_t Cfg``, which has exactly two values.

========================== ============== ==============
Parameter                  ``GlCfgLarge`` ``GlCfgSmall``
========================== ============== ==============
Capacity, ways             64 KiB, 16     32 KiB, 8
Sets, line size            64, 64 B       64, 64 B
Load pipes (``NumPipes``)  2              1
MSHRs, targets each        16, 8          8, 8
Pending-miss queue         4              2
Store buffer entries       16             8
Fill buffer lines          6              2
Victim buffer lines        4              2
Snoop data buffer lines    2              2
Eviction notice queue      8              8
SNP, RSP in, DAT in depth  4, 4, 6        4, 4, 6
========================== ============== ==============

Both builds have a 56-bit physical address (PA), eight 8-byte data banks and
64 sets, so PA[11:0] is the set index and line offset and equals VA[11:0].

Transfers
---------

Every core channel is a valid/stop channel as in "Synchronous Elastic
Systems", section "Basics of elastic systems" (the SELF protocol). We count
cycles by rising edges of ``clk_i``. A transfer happens in a cycle where
``valid`` is high and ``stop`` is low at the edge.

* A sender may raise ``valid`` in any cycle, whatever ``stop`` is.
* Persistence: once ``valid`` is high, the sender keeps it high and keeps the
  payload unchanged until the transfer. The only exception is a load response
  removed by a kill (see `Kill`_).
* ``stop`` may be asserted in any cycle, with or without ``valid``, and for
  any number of cycles. This holds for the cache's stop outputs and for the
  core's stop inputs.
* The payload is undefined while ``valid`` is low.
* Every output of the cache comes from a register, with two exceptions. Every
  stop output is forced high while ``rst_ni`` is low, and a kill lowers
  ``ld_rsp_valid_o`` of a covered response in its own cycle. The core's kill
  must therefore not depend on ``ld_rsp_valid_o`` in the same cycle.

The kill input has no stop and is taken in every cycle where it is valid. The
fabric links have no stop. They use credits instead (see `Fabric port`_).

Ports
-----

An integrator instantiates one of the build tops, ``gl_l1d_large`` or
``gl_l1d_small``. They have no parameters and connect every port by name to
``gl_l1d`` with ``GlCfgLarge`` or ``GlCfgSmall``. ``gl_l1d`` also takes the
request and response types as type parameters. Their defaults are the
``gl_pkg`` types below, and only those are supported.

In the table, P is the number of load pipes (2 in the large build, 1 in the
small build). A per-pipe port is a packed array ``[P-1:0]``, and element ``p``
belongs to pipe ``p``. A width written as P x 38 is an array of P structs of
38 bits.

.. list-table:: Core ports
   :header-rows: 1
   :widths: 24 6 10 60

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk_i``
     - in
     - 1
     - clock
   * - ``rst_ni``
     - in
     - 1
     - asynchronous reset, active low (see `Reset`_)
   * - ``ld_req_valid_i``
     - in
     - P
     - load request valid, per pipe
   * - ``ld_req_i``
     - in
     - P x 38
     - load request (``gl_ld_req_t``)
   * - ``ld_req_stop_o``
     - out
     - P
     - load request stop
   * - ``ld_pa_valid_i``
     - in
     - P
     - PA beat valid, per pipe
   * - ``ld_pa_i``
     - in
     - P x 45
     - PA beat or cancel (``gl_ld_pa_t``)
   * - ``ld_pa_stop_o``
     - out
     - P
     - PA beat stop
   * - ``ld_rsp_valid_o``
     - out
     - P
     - load response valid, per pipe
   * - ``ld_rsp_o``
     - out
     - P x 73
     - load response (``gl_ld_rsp_t``)
   * - ``ld_rsp_stop_i``
     - in
     - P
     - load response stop
   * - ``ld_kill_valid_i``
     - in
     - 1
     - kill valid, no stop (see `Kill`_)
   * - ``ld_kill_i``
     - in
     - 8
     - kill (``gl_ld_kill_t``), acts on every pipe
   * - ``st_valid_i``
     - in
     - 1
     - committed store valid
   * - ``st_i``
     - in
     - 125
     - committed store (``gl_st_req_t``)
   * - ``st_stop_o``
     - out
     - 1
     - committed store stop
   * - ``amo_req_valid_i``
     - in
     - 1
     - atomic or CBO request valid
   * - ``amo_req_i``
     - in
     - 129
     - atomic or CBO request (``gl_amo_req_t``)
   * - ``amo_req_stop_o``
     - out
     - 1
     - atomic request stop
   * - ``amo_rsp_valid_o``
     - out
     - 1
     - atomic response valid
   * - ``amo_rsp_o``
     - out
     - 70
     - atomic response (``gl_amo_rsp_t``)
   * - ``amo_rsp_stop_i``
     - in
     - 1
     - atomic response stop
   * - ``reg_req_valid_i``
     - in
     - 1
     - register request valid
   * - ``reg_req_i``
     - in
     - 73
     - register request (``gl_reg_req_t``)
   * - ``reg_req_stop_o``
     - out
     - 1
     - register request stop
   * - ``reg_rsp_valid_o``
     - out
     - 1
     - register response valid
   * - ``reg_rsp_o``
     - out
     - 65
     - register response (``gl_reg_rsp_t``)
   * - ``reg_rsp_stop_i``
     - in
     - 1
     - register response stop
   * - ``evn_valid_o``
     - out
     - 1
     - eviction notice valid
   * - ``evn_o``
     - out
     - 53
     - eviction notice (``gl_evn_t``)
   * - ``evn_stop_i``
     - in
     - 1
     - eviction notice stop
   * - ``sb_empty_o``
     - out
     - 1
     - the store buffer holds no store, a registered level
   * - ``err_irq_o``
     - out
     - 1
     - error interrupt, a registered level (see `Error recording`_)

The fabric ports and the link handshake are listed under `Fabric port`_.

Core types
----------

Packed structs list their first field at the most significant bits.

.. list-table:: Core channel fields
   :header-rows: 1
   :widths: 18 14 10 58

   * - Type (width)
     - Field
     - Bits
     - Meaning
   * - ``gl_ld_req_t`` (38)
     - ``id``
     - 37:31
     - load id, LQ index in [5:0] and wrap bit in [6]
   * -
     - ``va``
     - 30:19
     - VA[11:0], set index and byte offset
   * -
     - ``vpn``
     - 18:3
     - VA[27:12], used only for the way predictor hash
   * -
     - ``size``
     - 2:1
     - ``gl_size_e``
   * -
     - ``sign``
     - 0
     - 1 sign-extends the loaded value, 0 zero-extends
   * - ``gl_ld_pa_t`` (45)
     - ``cancel``
     - 44
     - 1 removes the request with no response (TLB miss or fault)
   * -
     - ``ppn``
     - 43:0
     - PA[55:12], ignored when ``cancel`` is 1
   * - ``gl_ld_rsp_t`` (73)
     - ``id``
     - 72:66
     - the request's id
   * -
     - ``data``
     - 65:2
     - loaded value, right-aligned and extended, undefined unless OK
   * -
     - ``status``
     - 1:0
     - ``gl_status_e``
   * - ``gl_ld_kill_t`` (8)
     - ``id``
     - 7:1
     - id of the oldest load to remove
   * -
     - ``younger``
     - 0
     - 1 also removes every younger load in flight
   * - ``gl_st_req_t`` (125)
     - ``wpa``
     - 124:72
     - PA[55:3], the 8-byte word
   * -
     - ``mask``
     - 71:64
     - bit ``b`` writes byte ``b`` of the word (PA[2:0] = ``b``)
   * -
     - ``data``
     - 63:0
     - byte ``b`` in ``data[8b+7:8b]``
   * - ``gl_amo_req_t`` (129)
     - ``id``
     - 128:125
     - atomic id
   * -
     - ``op``
     - 124:121
     - ``gl_amo_op_e``
   * -
     - ``dword``
     - 120
     - 1 for D (8 bytes), 0 for W (4 bytes)
   * -
     - ``pa``
     - 119:64
     - PA[55:0]
   * -
     - ``data``
     - 63:0
     - operand (W uses [31:0])
   * - ``gl_amo_rsp_t`` (70)
     - ``id``
     - 69:66
     - the request's id
   * -
     - ``data``
     - 65:2
     - old value, SC result, or 0 for a CBO
   * -
     - ``status``
     - 1:0
     - ``gl_status_e``, OK or ERROR
   * - ``gl_reg_req_t`` (73)
     - ``addr``
     - 72:65
     - byte address
   * -
     - ``write``
     - 64
     - 1 write, 0 read
   * -
     - ``wdata``
     - 63:0
     - write data
   * - ``gl_reg_rsp_t`` (65)
     - ``rdata``
     - 64:1
     - read data, 0 for a write or an error
   * -
     - ``error``
     - 0
     - unmapped or unaligned address
   * - ``gl_evn_t`` (53)
     - ``line``
     - 52:3
     - PA[55:6] of the line that left, undefined if ``all_lines``
   * -
     - ``cause``
     - 2:1
     - ``gl_evn_cause_e``, undefined if ``all_lines``
   * -
     - ``all_lines``
     - 0
     - 1 covers every line (notice queue overflow)

================== ===== =====================================================
Enum               Value Name
================== ===== =====================================================
``gl_size_e``      0..3  ``SizeB`` 1 byte, ``SizeH`` 2, ``SizeW`` 4, ``SizeD`` 8
``gl_status_e``    0     ``LdOk``
\                  1     ``LdRetry`` (loads only)
\                  2     ``LdError``
\                  3     never sent
``gl_evn_cause_e`` 0     ``EvnSnoop``
\                  1     ``EvnReplace``
\                  2     ``EvnMaint`` (CBO or flush-all)
\                  3     never sent
================== ===== =====================================================

``gl_amo_op_e`` is listed with the atomic channel.

Load ports
----------

Each load pipe has its own port. A load is sent as two beats on two channels,
a request beat and a PA beat, which join inside the pipe. The response comes
back on the same port.

Request and PA beats
~~~~~~~~~~~~~~~~~~~~

The PA beats of a port pair with its requests in order, so the n-th PA beat
that transfers on a port belongs to the n-th request that transferred there.

* A PA beat transfers at the earliest in the cycle after its request. It may
  come any number of cycles later, and the pipe waits for it. Later requests
  on the port then wait too, and ``ld_req_stop_o`` may rise.
* The load's PA is ``{ppn, va}``. The ``vpn`` field only picks the predicted
  way and never changes a result.
* A PA beat with ``cancel`` set removes its request. No response is sent and
  nothing else happens. This is the anti-token of "Synchronous Elastic
  Systems", section "Early evaluation and performance analysis".
* The core sends exactly one PA beat or cancel for every request that
  transferred, killed or not. A request killed in a cycle before its PA beat
  transfers leaves an anti-token in the PA path, which absorbs exactly one PA
  beat or cancel without effect, so the next request never pairs with a
  stale PA. A request killed in the cycle of its PA beat or later may send a
  read (see `Kill`_).

At most one load with a given id is in flight. A load is in flight from its
request's transfer until its response transfers, it is killed, or its cancel
transfers. The ids in flight, and the id of any kill, lie within 64
consecutive LQ positions, so the wrap-bit age compare below is exact.

Responses
~~~~~~~~~

Every load that is neither killed nor cancelled gets exactly one response on
its port.

* OK: ``data`` holds the loaded value. The 8-byte word at PA[55:3] is read
  little-endian, shifted right by 8 x PA[2:0] bits, cut to the size, and
  sign-extended when ``sign`` is 1 or zero-extended when it is 0 (``ld_align``
  in ``gl_pkg``). ``sign`` has no effect for ``SizeD``.
* RETRY: the load is removed. The core issues it again later, with the same
  id or another.
* ERROR: the load is removed.

``data`` is undefined for RETRY and ERROR. RETRY is used only for a miss that
meets one of the structural waits below. A load that hits never gets RETRY.
Short waits, such as a bank conflict, stall the pipe through ``stop`` instead.

.. list-table:: RETRY and ERROR causes
   :header-rows: 1
   :widths: 10 60 30

   * - Status
     - Cause
     - A RETRY cause ends when
   * - RETRY
     - The load misses, every MSHR is busy and the pending-miss queue is full.
     - an MSHR or queue entry frees
   * - RETRY
     - The load misses and needs a new MSHR or queue entry while load misses
       are held back after a store's or atomic's permission miss was refused
       for lack of room.
     - a permission miss takes an entry, or 64 cycles after the last refusal
   * - RETRY
     - The MSHR or queued miss for the line already holds 8 targets.
     - that fill has answered
   * - RETRY
     - The line is in the victim buffer (a dirty victim waiting for WbGo or
       WbStale).
     - the writeback ends
   * - RETRY
     - The line is in the fill buffer waiting to be installed.
     - the install has written the state
   * - RETRY
     - The line's read has had a DAT in beat with the error flag, and the
       cache has not yet taken the last beat of that CompData. A load that
       transfers shortly before that beat may still join the read and get
       ERROR, within the bound given under `Committed stores`_.
     - the last beat is taken
   * - RETRY
     - The load misses and the store buffer holds some of its bytes but not
       all.
     - those stores drain
   * - ERROR
     - Misaligned: PA[2:0] is not a multiple of the size. No MSHR is used and
       nothing is sent on the fabric.
     -
   * - ERROR
     - The CompData for the line arrived with its error flag. Every live
       target of that MSHR gets ERROR, including loads that merged into it
       later, within the bound given under `Committed stores`_.
     -

A misaligned load that is cancelled gets no response, since the cancel
removes it first. A miss whose bytes are all in the store buffer is answered
OK from the store buffer.

A load that hits takes the youngest bytes of matching committed stores over
the array data, so a committed store is always seen by loads that follow it
(see `Where requests meet`_).

Order and latency
~~~~~~~~~~~~~~~~~

Responses that the pipe produces itself transfer in request order on their
port. These are hits, answers from the store buffer, RETRY, and ERROR for
misalignment. Responses from the fill path (a miss's data, or ERROR for a
fill error) may transfer before or after responses to later requests on the
same port. There is no order between ports.

The transfer order of responses, and which loads get RETRY, depend on
timing. The data of an OK response does not, as long as no other agent
writes the line, so two runs with different stops on the channels return the
same value for each load.

Latency is counted from the cycle in which the request transfers (t) to the
cycle in which the response transfers.

======================================================= =========
Load                                                    Response
======================================================= =========
hit, predicted way right                                t+3
hit, predicted way wrong, or way predictor disabled     t+4
======================================================= =========

These figures hold when the PA beat transfers at t+1, the load meets no bank
conflict, ``ld_rsp_stop_i`` is low and no earlier response is waiting on the
port. Under two-pipe traffic a load that loses a bank conflict answers one
cycle later, and the load behind a mispredicted hit on the same port waits one
cycle so hits stay in order. The cache's own store and atomic accesses to a
bank go ahead of loads. Two stores with partial words, granted back to back,
can hold one bank for 4 cycles in a row, and a load that meets them answers
up to 4 cycles later, whether its way was predicted or not. An atomic holds
the bank for one cycle at a time, which delays a predicted load by one cycle
and a mispredicted hit by two.

Each way holds an 8-bit micro-tag. A load's hash is VA[19:12] XOR VA[27:20]
(``utag_hash`` of ``vpn``). A hit is predicted right when the way holding the
line is the only way of the set that carries the load's hash, and wrong when
only other ways carry it. When no way or several ways carry it, either can
happen. A mispredicted hit writes the load's hash into its way, and the way
that was predicted keeps it, so the same load repeated may hit at 3 or at 4
cycles. An install writes the hash of the load that
allocated the miss, so the first hit of that load's page on the new line is
predicted. A later load that joined the miss through another virtual page
keeps the first load's hash. A line brought in by a store gets the hash of
PA[27:12], because stores carry no virtual address.

Kill
~~~~

``ld_kill_valid_i`` with ``ld_kill_i`` in cycle t removes loads on every
port. The kill covers the in-flight load whose id equals ``id`` and, when
``younger`` is 1, every in-flight load younger than ``id``. A request that
transfers in cycle t is in flight for this purpose.

A load with id ``x`` is younger than id ``k`` when ``x[6] == k[6]`` and
``x[5:0] > k[5:0]``, or when ``x[6] != k[6]`` and ``x[5:0] < k[5:0]``
(``ld_younger`` in ``gl_pkg``).

* No response of a covered load transfers in cycle t or later. When a covered
  response is on ``ld_rsp_valid_o`` in cycle t, the cache lowers its valid in
  that cycle, so the kill wins over the transfer.
* A kill removes only loads in flight, and one that covers none is ignored.
  With ``younger`` set, the younger loads in flight are removed even when
  ``id`` itself is not in flight.
* A killed load may or may not send a read for its line, depending on the
  cycle of the kill. A read that has been sent completes, and its line is
  installed as for any other miss. The install may replace another line,
  which then gets its notice and loses a reservation it held, and a
  CompData with the error flag sets ``FILL``.
* The ids of covered loads may be used again by requests that transfer in
  cycle t+1 or later.
* The core still sends the PA beat of a killed request (see above).
* The core keeps a presented request until it transfers, even when it has
  squashed that load. A request that transfers after the kill's cycle is
  not covered and needs a kill of its own.

Committed stores
----------------

The store channel carries stores that the core has committed. They have no
response, and the cache must perform every one of them.

``mask`` must be one naturally aligned group of 1, 2, 4 or 8 bytes (``0x01``
to ``0x80``, ``0x03``, ``0x0c``, ``0x30``, ``0xc0``, ``0x0f``, ``0xf0`` or
``0xff``). Any other mask, zero included, is misaligned. A misaligned store
is dropped with no effect except the sticky error ``MISALIGNED_STORE``, and
its address is recorded in ``ERR_ADDR``.

* Stores to one line are performed in the order they transfer. Stores to
  different lines may become visible to other caches in any order.
* A store merges into the youngest entry of its line while that entry is still
  open, or else takes a new entry. There are 16 entries (8 in the small
  build), each holding one line. ``st_stop_o`` is asserted while no entry is
  free.
* A store is performed when its bytes are written into the array with the
  line in M. Until then, snoops do not see it.
* ``sb_empty_o`` is low from the cycle after a store transfers until every
  store that has transferred has been performed or dropped. A store that is
  performed is seen by every later snoop and by every load. A misaligned
  store is dropped at once, so it lowers ``sb_empty_o`` for one cycle only.

A CompData with the error flag for a line that a store buffer entry is
waiting on drops that entry, with every store merged into it. This sets
``STORE_LOST`` and records the line in ``ERR_ADDR``. A store to the line
stays mergeable until the drop, so a store that transfers shortly before or
after the CompData may be dropped as well. The bound is counted from the
transfer of the CompData's last beat on DAT in, and holds whatever the fill
buffer and the DAT in queue are doing:

* A store that transfers 3 or more cycles after that beat is not dropped by
  that CompData.
* A load whose request transfers 3 or more cycles after that beat is never
  answered ERROR by that CompData.
* An atomic whose request transfers 2 cycles before that beat, or later, is
  never answered ERROR by that CompData. An atomic waits for the store
  buffer to be empty before it asks the state pipe for its line, and its
  permission miss reaches the MSHRs 4 or more cycles after its request
  transfers.

Such a store takes a new entry, which asks for the line again once the
failed read has ended, and such a load gets RETRY or misses again. Such an
atomic asks again after a back-off. A later read of the line may fail as
well, and its CompData then counts from its own last beat.

Atomics and CBOs
----------------

An atomic request carries an id, an operation and a PA. Atomics are performed
one at a time, in the order their requests transfer, and each gets exactly
one response. Responses transfer in request order. The core never has two
atomics in flight with one id.

=================== ===== ========================================== ======================
Op                  Value Memory effect                              Response ``data``
=================== ===== ========================================== ======================
``AmoLr``           0     none, sets the reservation                 loaded value
``AmoSc``           1     writes ``data`` if the SC succeeds         0 success, 1 failure
``AmoSwap``         2     ``data``                                   old value
``AmoAdd``          3     old + ``data``                             old value
``AmoAnd``          4     old AND ``data``                           old value
``AmoOr``           5     old OR ``data``                            old value
``AmoXor``          6     old XOR ``data``                           old value
``AmoMin``          7     signed minimum of old and ``data``         old value
``AmoMax``          8     signed maximum                             old value
``AmoMinu``         9     unsigned minimum                           old value
``AmoMaxu``         10    unsigned maximum                           old value
``AmoCboClean``     11    dirty data written back, line stays valid  0
``AmoCboInval``     12    as ``AmoCboFlush``                         0
``AmoCboFlush``     13    dirty data written back, line left in I    0
=================== ===== ========================================== ======================

* W operates on the 4 bytes at ``pa`` with ``data[31:0]`` and returns the old
  word sign-extended to 64 bits, as RISC-V does. D operates on 8 bytes.
* ``pa`` must be a multiple of 4 for W and of 8 for D. A misaligned atomic gets
  ERROR and has no effect. CBOs take any address in the line and ignore
  ``dword`` and ``data``.
* Op values 14 and 15 get ERROR and have no effect.
* CBO inval writes dirty data back before it invalidates, so no store is lost.
  CBO clean turns M into E and O into S.
* A dirty line is written back with WriteClean (CBO clean) or WriteBack (CBO
  flush or inval). CBO flush or inval of a clean line sends Evict. A CBO on an
  absent line, and CBO clean on a clean line, send nothing.
* The response transfers after the writeback has ended (its data has left on
  DAT out, or WbStale arrived). A CBO that sends no writeback still waits
  until the beats that had left the victim and snoop data buffers for DAT out
  when it was decided have gone out on the link, because its line may have
  just left the victim buffer. A CBO whose line is still in the victim buffer
  waits until the line has left it, because the state pipe retries it
  (chapter "State pipe", section "T1: compare and decide").
* A CompData with the error flag for the atomic's line gives ERROR with no
  effect, within the bound given under `Committed stores`_.
* Atomics never get RETRY.

Every atomic is ordered after every store that transferred before it, because
it waits until the store buffer is empty. This holds for every response, an
ERROR or a failed SC included. Stores that transfer after the atomic's request
are performed after it, and ``st_stop_o`` may stay asserted while an atomic is
in progress. A load whose request transfers after an atomic's response sees
the atomic's result.

LR and SC
~~~~~~~~~

The cache holds one reservation, for one line. LR takes its line in E or M,
sets the reservation and opens a hold window on the line of ``LR_HOLD`` cycles
(register ``CONTROL``). Snoops on the line wait while the window is open. An
SC or a CBO on the line closes the window early.

* The reservation is cleared by any snoop on its line that is not dropped as
  a protocol error, the line leaving the
  cache (replacement, CBO, flush-all), another LR, any SC, a CBO on the line,
  and reset. Loads and stores of this core leave it alone.
* An SC succeeds when the reservation is set, covers the SC's line and the
  line is in E or M. Its width need not match the LR's.
* An SC that reaches its line while the hold window is open succeeds even when
  a snoop on the line is waiting. The snoop is answered after the SC's write.
  How long the SC holds the line, and what that adds to the snoop's answer,
  is given in the chapter "State pipe", section "Line locks".
* With ``LR_HOLD`` at 0 no window opens, and a snoop between LR and SC makes
  the SC fail.

Registers
---------

Registers are 64 bits wide at 8-bit byte addresses. Every access is a whole
register. Each request gets one response, in request order, and a write takes
effect before its response transfers.

* An address that is not a multiple of 8, or is not in the map, answers with
  ``error`` set and ``rdata`` 0, and has no effect.
* Writes to read-only registers and fields are ignored and answer without
  error. Unlisted bits read 0.
* W1C bits are cleared by writing 1, and a W1 bit acts when 1 is written.
* The register header of the block gives the same map for software (offsets,
  bit positions and masks).

======= ============== ====== =========================================
Address Register       Access Use
======= ============== ====== =========================================
0x00    ``ID``         RO     build constants, release number
0x08    ``CONTROL``    RW     way predictor, LR hold window, interrupt
0x10    ``FLUSH``      RW     flush-all start and busy
0x18    ``STATUS``     RO     store buffer, flush, link
0x20    ``ERR_STATUS`` W1C    sticky error causes
0x28    ``ERR_ADDR``   RO/W1C address of the first recorded error
======= ============== ====== =========================================

.. list-table:: Register fields
   :header-rows: 1
   :widths: 14 16 8 8 8 46

   * - Register
     - Field
     - Bits
     - Access
     - Reset
     - Meaning
   * - ``ID``
     - ``WAYS``
     - 7:0
     - RO
     - 16 / 8
     - ways (large / small build)
   * -
     - ``LD_PIPES``
     - 15:8
     - RO
     - 2 / 1
     - load pipes
   * -
     - ``MSHRS``
     - 23:16
     - RO
     - 16 / 8
     - MSHRs
   * -
     - ``SB_ENTRIES``
     - 31:24
     - RO
     - 16 / 8
     - store buffer entries
   * -
     - ``VERSION_MINOR``
     - 39:32
     - RO
     - 0
     - minor release number
   * -
     - ``VERSION_MAJOR``
     - 47:40
     - RO
     - 1
     - major release number
   * - ``CONTROL``
     - ``WP_EN``
     - 0
     - RW
     - 1
     - way predictor enable, with 0 every hit takes the 4-cycle path
   * -
     - ``LR_HOLD``
     - 12:8
     - RW
     - 12
     - LR hold window in cycles (0 to 12), a larger value is written as 12
   * -
     - ``ERR_IRQ_EN``
     - 16
     - RW
     - 0
     - error interrupt enable
   * - ``FLUSH``
     - ``START``
     - 0
     - W1
     - 0
     - writing 1 starts flush-all unless ``BUSY`` is 1, reads 0
   * -
     - ``BUSY``
     - 1
     - RO
     - 0
     - flush-all in progress
   * - ``STATUS``
     - ``SB_EMPTY``
     - 0
     - RO
     - 1
     - same as ``sb_empty_o``
   * -
     - ``FLUSH_BUSY``
     - 1
     - RO
     - 0
     - same as ``FLUSH.BUSY``
   * -
     - ``LINK_UP``
     - 2
     - RO
     - 0
     - the fabric link is up
   * - ``ERR_STATUS``
     - ``PROTOCOL``
     - 0
     - W1C
     - 0
     - a flit that the current state does not expect was dropped, or a
       CompData granted a state that does not fit its request (chapter
       "Fabric protocol", section "Grant checks")
   * -
     - ``FILL``
     - 1
     - W1C
     - 0
     - a CompData arrived with its error flag
   * -
     - ``STORE_LOST``
     - 2
     - W1C
     - 0
     - committed stores were dropped by a fill error
   * -
     - ``MISALIGNED_STORE``
     - 3
     - W1C
     - 0
     - a store with a misaligned mask was dropped
   * - ``ERR_ADDR``
     - ``ADDR``
     - 55:0
     - RO
     - 0
     - PA of the error, a line address (bits [5:0] zero) for ``FILL`` and
       ``STORE_LOST`` and a word address (bits [2:0] zero) for
       ``MISALIGNED_STORE``
   * -
     - ``CAUSE``
     - 57:56
     - RO
     - 0
     - the ``ERR_STATUS`` bit number of the recorded error (1, 2 or 3)
   * -
     - ``VALID``
     - 63
     - W1C
     - 0
     - ``ADDR`` and ``CAUSE`` hold an error

The ID value of release 1.0 is ``0x0000_0100_1010_0210`` in the large build
and ``0x0000_0100_0808_0108`` in the small build.

Error recording
~~~~~~~~~~~~~~~

A cause bit is set when its error is detected and stays set until software
writes 1 to it. A set and a clear of the same bit in one cycle leave it set.
The exact cycle is not specified, so tests read ``ERR_STATUS`` after the
traffic that caused the error has drained.

``ERR_ADDR`` holds the first error with an address. It captures one while
``VALID`` is 0 and in the cycle of a write that clears ``VALID``, and keeps
its value otherwise. When errors with an address arrive in one cycle, the one
with the lower cause bit is recorded. ``PROTOCOL`` records no address, because
the offending flit need not carry one.

Writing 1 to ``VALID`` in a cycle with no such error clears the whole
register, so ``ERR_ADDR`` reads 0 whenever ``VALID`` is 0.

Dirty data that the home drops when this cache is reset is not recorded here,
because the reset clears these registers. The home reports it.

``err_irq_o`` is ``ERR_IRQ_EN`` AND (``ERR_STATUS`` not zero), registered, so
it follows the registers by one cycle.

Flush-all
~~~~~~~~~

Writing 1 to ``FLUSH.START`` sets ``BUSY``. A read whose request transfers
after that write's response returns ``BUSY`` as 1 until the flush has ended.

1. At most 3 cycles after the write request transfers, the load request,
   store and atomic channels stop. Requests that transferred before that complete normally.
   A load request that its port was already stopping then is still taken
   once the port has room, and the port stops after it.
   The PA beats, the register channel and the kill input stay open.
2. The walk starts when the store buffer, the load pipes, every MSHR, the
   pending-miss queue and the fill buffer are empty and the atomic unit is
   idle.
3. Every way of every set is written back if dirty (WriteBack) or evicted if
   clean (Evict), and left in I. Each line that leaves gets a notice with
   cause ``EvnMaint``.
4. ``BUSY`` clears once the walk is done and the victim buffer is empty, so
   every dirty line has reached the home. The core channels then open.

Snoops are served throughout.

Eviction notices
----------------

The notice channel tells the core's LQ which lines have left the cache, so it
can order its loads. Every line that leaves a valid state (a way or the fill
buffer) gets exactly one notice naming it, or is covered by a later
``all_lines`` notice.

============== ==================================================================
Cause          Sent when
============== ==================================================================
``EvnSnoop``   a SnpUnique or SnpInvalid leaves the line in I, in a way or in the fill buffer
``EvnReplace`` an install replaces the line
``EvnMaint``   CBO flush or inval, or flush-all, removes the line
============== ==================================================================

SnpShared, CBO clean and snoops that find no valid copy send no notice.
Neither does a fill that installs nothing after a grant of I, O or an unused
code, or after the error flag on one beat only, even when loads were answered
with its data.

* A notice for a line transfers only after every load response, on every port,
  that carries data read from that line before it left.
* The queue holds 8 notices. When it is full, the notices collapse into one
  ``all_lines`` notice, which covers every line that left before it was
  formed and waits for the responses of all of them. A stopped notice channel
  therefore never holds up a snoop.

Fabric port
-----------

The fabric port has six links in four channel classes. Every link has a
``valid`` wire and a flit from the sender and a ``credit`` wire back from the
receiver. There is no stop. The messages, their fields and the rules for
answering them are in the chapter "Fabric protocol".

.. list-table:: Fabric ports
   :header-rows: 1
   :widths: 24 6 10 60

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``link_req_o``
     - out
     - 1
     - link request (see `Link handshake`_)
   * - ``link_ack_i``
     - in
     - 1
     - link acknowledge
   * - ``req_valid_o``
     - out
     - 1
     - REQ flit valid
   * - ``req_flit_o``
     - out
     - 59
     - REQ flit (``gl_req_flit_t``)
   * - ``req_credit_i``
     - in
     - 1
     - REQ credit return from the home
   * - ``snp_valid_i``
     - in
     - 1
     - SNP flit valid
   * - ``snp_flit_i``
     - in
     - 58
     - SNP flit (``gl_snp_flit_t``)
   * - ``snp_credit_o``
     - out
     - 1
     - SNP credit return to the home
   * - ``rsp_out_valid_o``
     - out
     - 1
     - RSP out flit valid
   * - ``rsp_out_flit_o``
     - out
     - 11
     - RSP out flit (``gl_rsp_out_flit_t``)
   * - ``rsp_out_credit_i``
     - in
     - 1
     - RSP out credit return from the home
   * - ``rsp_in_valid_i``
     - in
     - 1
     - RSP in flit valid
   * - ``rsp_in_flit_i``
     - in
     - 7
     - RSP in flit (``gl_rsp_in_flit_t``)
   * - ``rsp_in_credit_o``
     - out
     - 1
     - RSP in credit return to the home
   * - ``dat_out_valid_o``
     - out
     - 1
     - DAT out flit valid
   * - ``dat_out_flit_o``
     - out
     - 264
     - DAT out flit (``gl_dat_out_flit_t``)
   * - ``dat_out_credit_i``
     - in
     - 1
     - DAT out credit return from the home
   * - ``dat_in_valid_i``
     - in
     - 1
     - DAT in flit valid
   * - ``dat_in_flit_i``
     - in
     - 266
     - DAT in flit (``gl_dat_in_flit_t``)
   * - ``dat_in_credit_o``
     - out
     - 1
     - DAT in credit return to the home

The cache receives SNP, RSP in and DAT in into buffers of 4, 4 and 6 flits,
and returns that many credits when the link comes up. The depths of REQ, RSP
out and DAT out are the home's.

Credits
~~~~~~~

* One flit takes one credit. A sender holds a credit count per link and sends
  a flit only when the count is above zero. ``valid`` is high for exactly one
  cycle per flit, and flits may follow each other in consecutive cycles.
* A receiver returns a credit by holding ``credit`` high for one cycle. A
  credit seen at an edge may be used for a flit at the next edge.
* Credit counts are zero while the link is down. When the link comes up, each
  receiver returns its full depth, one credit a cycle, and afterwards one
  credit for every entry that leaves its buffer. The home may return its
  first credit in the cycle in which it raises ``link_ack_i``.
* An inbound flit that arrives without a credit for it is dropped and sets
  ``PROTOCOL``.
* The cache counts up to 16 credits on each outbound link, so the home must
  not advertise more than 16 on REQ, RSP out or DAT out.

Flit fields
~~~~~~~~~~~

``txn`` names the cache's own transaction. ``txn[4]`` is 0 for an MSHR and 1
for a victim buffer entry, and ``txn[3:0]`` is the entry. A data beat carries
32 bytes. Beat 0 holds line bytes 0 to 31 and beat 1 bytes 32 to 63, with
byte ``b`` of the beat in ``data[8b+7:8b]``.

.. list-table:: Fabric flit fields
   :header-rows: 1
   :widths: 22 12 10 56

   * - Type (width)
     - Field
     - Bits
     - Meaning
   * - ``gl_req_flit_t`` (59)
     - ``op``
     - 58:56
     - ``gl_req_op_e``
   * -
     - ``txn``
     - 55:51
     - MSHR for reads and upgrades, victim buffer entry for WriteBack and
       WriteClean, 0 for Evict
   * -
     - ``line``
     - 50:1
     - PA[55:6]
   * -
     - ``crit_beat``
     - 0
     - beat wanted first (PA[5] of the first target), 0 except for reads
   * - ``gl_snp_flit_t`` (58)
     - ``op``
     - 57:56
     - ``gl_snp_op_e``
   * -
     - ``snp_id``
     - 55:50
     - the home's snoop id, returned in SnpResp and SnpData
   * -
     - ``line``
     - 49:0
     - PA[55:6]
   * - ``gl_rsp_out_flit_t`` (11)
     - ``op``
     - 10
     - ``gl_rsp_out_op_e``
   * -
     - ``id``
     - 9:4
     - snoop id for SnpResp, ``{0, txn}`` for CompAck
   * -
     - ``state``
     - 3:1
     - SnpResp final state (I, S or O), 0 for CompAck
   * -
     - ``data``
     - 0
     - SnpResp with SnpData to follow, 0 for CompAck
   * - ``gl_rsp_in_flit_t`` (7)
     - ``op``
     - 6:5
     - ``gl_rsp_in_op_e``
   * -
     - ``txn``
     - 4:0
     - the cache's transaction
   * - ``gl_dat_out_flit_t`` (264)
     - ``op``
     - 263
     - ``gl_dat_out_op_e``
   * -
     - ``id``
     - 262:257
     - ``{0, txn}`` for WbData, snoop id for SnpData
   * -
     - ``beat``
     - 256
     - beat index
   * -
     - ``data``
     - 255:0
     - 32 bytes
   * - ``gl_dat_in_flit_t`` (266)
     - ``txn``
     - 265:261
     - the MSHR
   * -
     - ``grant``
     - 260:258
     - ``gl_moesi_e``, S, E or M
   * -
     - ``beat``
     - 257
     - beat index
   * -
     - ``error``
     - 256
     - the home could not supply the line, nothing is granted
   * -
     - ``data``
     - 255:0
     - 32 bytes

=================== ===== ===========================================================
Enum                Value Name
=================== ===== ===========================================================
``gl_moesi_e``      0..4  ``MoesiI``, ``MoesiS``, ``MoesiE``, ``MoesiO``, ``MoesiM``
``gl_req_op_e``     0..5  ``ReqReadShared``, ``ReqReadUnique``, ``ReqUpgrade``,
                          ``ReqWriteBack``, ``ReqWriteClean``, ``ReqEvict``
``gl_snp_op_e``     0..2  ``SnpShared``, ``SnpUnique``, ``SnpInvalid``
``gl_rsp_out_op_e`` 0, 1  ``RspSnpResp``, ``RspCompAck``
``gl_rsp_in_op_e``  0..2  ``RspComp``, ``RspWbGo``, ``RspWbStale``
``gl_dat_out_op_e`` 0, 1  ``DatWbData``, ``DatSnpData``
=================== ===== ===========================================================

Values not listed are never sent by the cache. An inbound flit with an
unlisted value, or one that the current state does not expect, is dropped and
sets ``PROTOCOL``. The ``grant`` of a CompData is the exception. A grant that
does not fit the request, including an unlisted value or a second beat whose
grant differs from the first, sets ``PROTOCOL`` but the CompData is taken. A
Comp that meets a read before the cache has taken any of its beats, and
before the fabric port has accepted a beat of it with the error flag, is
taken in the same way. The chapter "Fabric protocol", section "Grant checks", describes
both.

Link handshake
~~~~~~~~~~~~~~

``link_req_o`` from the cache and ``link_ack_i`` from the home bracket all
traffic. The link is up while both are high.

1. Reset drops ``link_req_o`` at once, and it stays low throughout reset.
2. After reset the cache keeps ``link_req_o`` low until it has sampled
   ``link_ack_i`` low. After a short reset the home may still be tearing down
   the old link with its acknowledge high, and that acknowledge must not be
   taken for a new one.
3. The cache then raises ``link_req_o`` and waits for ``link_ack_i`` to rise.
4. Once the link is up, credits flow in both directions. No REQ flit is sent
   before that.

Flits and credit pulses that arrive while the link is down are dropped
without an error. The home drops ``link_ack_i`` only after the cache has
dropped its request, and only once it has ended every open transaction of
this cache, removed it as a holder, discarded its flits and cleared its
credits. Should ``link_ack_i`` fall while the link is up, the cache drops its
request, clears its credit counts and starts again at step 2. What it keeps
is given under `Reset of the home`_.

Every input from the home, ``link_ack_i`` included, must change only on edges
of ``clk_i``, also when the home's reset asserts, because the cache samples
them with no synchronizer. The home must take ``link_req_o`` through a
synchronizer (see `Reset`_).

Reset
-----

``rst_ni`` is asserted asynchronously and released in step with ``clk_i``. It
may be held for any number of cycles, at least one edge. The cache has one
clock and one reset, and ``rst_ni`` resets the core side and the fabric side
together. Neither side can be reset alone. A reset of the home reaches the
cache only through ``link_ack_i`` (see `Reset of the home`_).

The integrator must release ``rst_ni`` through a reset synchronizer of at
least two flops clocked by ``clk_i`` on the cache's clock tree. The flops are
cleared asynchronously by the reset source, and the last one drives
``rst_ni``, so the release leaves on a clock edge. The release must reach
``rst_ni`` no earlier than 34 ps and no later than 781 ps (30% of the cycle)
after that edge at the synchronizer, the window of a data input. The layout
times recovery and removal against this window, so every flop of the cache
leaves reset on the same edge.

Reset does the following:

* Every line becomes I. SRAM contents are not reset and are never trusted.
* Every MSHR, pending miss, fill, victim, snoop data and store buffer entry is
  cleared, along with every response buffer, the notice queue, the
  reservation, every lock and hold window, every owed data slot and owing
  flag, and every credit count.
* The registers take their reset values.
* Loads, stores, atomics and register requests in flight are lost with no
  response. Committed stores not yet performed and dirty lines are lost, and
  the home reports the lost dirty data. No notice is sent, and the core
  treats a reset of the cache as the loss of every line.

While ``rst_ni`` is low no port accepts a transfer. Every ``stop`` output is
high, every ``valid`` output and every credit output is low, and inbound
flits are dropped. In the first cycle with ``rst_ni`` high every stop output
is low and a request is accepted. A load that misses then waits for the link,
so the response follows the handshake and the first fill.

During reset ``link_req_o`` and ``err_irq_o`` are low and ``sb_empty_o`` is
high. ``link_req_o`` and the valid and credit outputs of the fabric port fall
asynchronously when ``rst_ni`` asserts.

Reset of the home
~~~~~~~~~~~~~~~~~

When ``link_ack_i`` falls while the link is up, the cache drops
``link_req_o``, clears its credit counts and starts a new handshake (see
`Link handshake`_). Nothing else in the cache is reset. The lines keep their
states, and the MSHRs, the victim and store buffers and the flits waiting to
be sent are kept. Those flits go out once the new link is up. A transaction
that the home ended is not recovered, so a load, store or atomic that waits
on it gets no response.

Flits still in the cache's receive buffers when ``link_ack_i`` falls, and
flits that arrive while the link is down, are discarded. A discarded snoop is
never answered, so a home that drops ``link_ack_i`` without resetting the
cache must first have every SNP credit back. A discarded response or data
flit leaves its transaction without an end, like a transaction that the home
ended. Owed snoop data is kept too and leaves after the new
handshake under its ``snp_id``, so the home keeps each snoop of this cache
open across the drop, and reuses none of their ids, until the SnpResp and any
SnpData have arrived.

A home that loses its directory state must therefore reset the cache too, by
asserting ``rst_ni`` no later than it drops ``link_ack_i``. The home's own
teardown after a reset of the cache alone is described under `Link
handshake`_.

Where requests meet
-------------------

The table gives the outcome wherever two requests meet on one address or
resource. Where it says the order is free, either outcome is correct and a
reference model must accept both.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Meeting
     - Outcome
   * - Load and committed store to one word
     - A load whose request transfers in a later cycle than the store returns
       the store's bytes or a later value. For a load whose request transfers
       in the same cycle or earlier, the order is free.
   * - Two committed stores to one word
     - Transfer order. The later store's bytes win.
   * - Load and snoop on one line
     - The order is free. The load returns the value from before the snoop or
       from a later fill. A response with data read before the line left
       transfers before the line's notice.
   * - Load and an install that replaces its line
     - The order is free. A load that reads the line before it leaves returns
       its data, and a later load misses and fetches it again. A response
       with data read before the line left transfers before its
       ``EvnReplace`` notice.
   * - Store drain and snoop on one line
     - Never lost. A store whose write has started lands before the snoop
       reads the line, so the snoop data contains it. Otherwise the store
       waits and asks for the line again with ReadUnique or Upgrade.
   * - Two misses on one line, in one pipe or two
     - One MSHR and one read. The later miss joins as a target. When both
       pipes miss in one cycle, pipe 1 joins pipe 0's entry.
   * - Loads of two pipes on one bank in one cycle
     - One read is granted and the other is delayed by at least a cycle.
       Round robin decides between the pipes, and a read refused 3 times in
       a row goes first (chapter "State pipe", section "Bank ranks"). Both
       return correct data, and there is no order between ports.
   * - Miss and a queued miss to one line
     - The later access joins the queued entry, or gets RETRY when its targets
       are full. The line is never fetched twice.
   * - Kill and a response with a covered id in one cycle
     - The kill wins. The response does not transfer in or after the kill's
       cycle.
   * - Kill and a miss in flight
     - No response. Whether the load's read is sent depends on the cycle of
       the kill (see `Kill`_). A read that has been sent completes and its
       line is installed.
   * - Atomic and the store buffer
     - The atomic waits until every store that transferred before it has been
       performed. Stores after it are performed after it.
   * - Atomic and a load to its line
     - A load whose request transfers after the atomic's response sees its
       result. Before that the order is free.
   * - Atomic and a snoop on its line
     - A snoop that reaches the state pipe after the atomic's grant waits for
       the atomic's write and sees it. A snoop that comes first takes the
       line, and the atomic asks for it again with ReadUnique or Upgrade.
   * - CBO and committed stores to its line
     - Stores that transferred before the CBO are performed before it, so a
       CBO clean or flush writes their bytes back. Stores that transfer after
       the CBO's request are performed after its response, and one whose line
       the CBO removed fetches it again.
   * - CBO and a load to its line
     - A CBO does not change the data, so a load returns the same value
       before and after it. A response with data read before the line left
       transfers before the line's ``EvnMaint`` notice.
   * - CBO and a snoop on its line
     - The one that reaches the state pipe first acts first. A CBO that finds
       the line gone sends nothing. A snoop that meets the CBO's WriteClean
       is handled as in the chapter "Fabric protocol", section "Races".
   * - LR, snoop, SC on one line
     - A snoop inside the hold window waits, and an SC that arrives in the
       window succeeds. A snoop after the window (or with ``LR_HOLD`` 0)
       clears the reservation and the SC fails.
   * - LR hold window and a committed store to its line
     - The store is performed once the window has closed, and the
       reservation stays set. An SC that follows the store waits for it, so
       it arrives after the window, and a snoop in between makes it fail.
   * - Flush-all and snoops
     - Snoops are served throughout the flush.
   * - Flush-all and misses, stores or an atomic in flight
     - They complete first, because the walk waits for them (step 2 of
       `Flush-all`_). Every line is I when ``BUSY`` clears.
   * - Flush-all and requests that arrive during it
     - Load requests, stores and atomics that have not transferred when
       their channels stop (step 1 of `Flush-all`_) wait until ``BUSY``
       clears. PA beats, kills and register requests are taken throughout. A
       write of 1 to ``FLUSH.START`` while ``BUSY`` is 1 is ignored.
   * - Register writes and traffic
     - Outside reset the register channel is stopped only by its own
       responses. A write to ``CONTROL`` takes effect before its response
       transfers. ``WP_EN`` is read by every load in its first stage, so a
       load in flight during the write may use either value, which changes
       only its latency.
       ``LR_HOLD`` is read when an LR sets the reservation, so an open hold
       window keeps its length.
   * - Snoop and a read of its line in an MSHR
     - The snoop belongs to an earlier transaction on the line, because the
       home sends no snoop to a cache whose own transaction on that line is
       open. It is answered from where the line is now, which is I when no
       way, fill buffer or victim buffer line holds it. The read is not
       changed.
   * - CBO and a pending WriteClean of its line
     - The CBO waits until WbGo or WbStale has ended the WriteClean.
   * - Read and a queued Evict of its own line
     - The Evict leaves on REQ first. The read waits until it has been sent.
   * - Load and a line with an open Upgrade
     - The load hits while the line is still in S or O.
   * - Store and a line with an open Upgrade
     - The store waits in the store buffer as a target of the Upgrade. If a
       snoop removes the line meanwhile, the Upgrade is converted to a read
       for a unique copy and answered by CompData (see the chapter "Fabric
       protocol"), and the store lands in that line.
       The line is never a victim, nor taken by a CBO or the walker, while
       the Upgrade is open.
   * - Store or atomic and a line with an open read
     - The store or atomic waits as a target of the read. When the line is
       installed in E or M, the install grants it at once, so no snoop can
       take the line before the write. When the line is installed in S or O,
       an Upgrade is sent for it, and it is performed once that Upgrade is
       granted. When a snoop has left the waiting line in I, it asks for the
       line again. A CompData with the error flag drops the store's entry
       (see `Committed stores`_) and answers the atomic with ERROR.
   * - Load and a way owing snoop data
     - A way left in O while it owes data still hits, and returns the owed
       data, which no store can change. A way left in I is invalid, so the
       load misses and sends ReadShared. The home answers that read only
       after this cache's owed data has left, because it serializes the line.
   * - Load and a line in the fill buffer
     - RETRY until the install has written the line's state.
   * - Load and a line in the victim buffer
     - RETRY until the writeback ends.
   * - Snoop and a line in the victim buffer
     - Answered I, with data unless the snoop is SnpInvalid. The entry
       becomes stale and the home later answers it with WbStale.
   * - Snoop and a line in the fill buffer
     - Applies to the granted state waiting there. A line left in I gets an
       ``EvnSnoop`` notice, since loads may have read the critical beat.
   * - Snoops to different lines
     - Answered in any order.
   * - Snoop and a line that owes data to an earlier snoop, or a snoop with
       the ``snp_id`` of such a snoop
     - A protocol error of the home (chapter "Fabric protocol", section
       "Cache transitions"). A line owes data while the data is still in its
       way or fill buffer line and has not been copied to a snoop data
       buffer. Of the two snoops, the one the state pipe decides second is
       dropped with ``ERR_STATUS.PROTOCOL`` set and gets no SnpResp and no
       data. It can be the earlier to arrive, when it waited for a lock or
       a hold window. The other snoop's data is sent once. Other breaches of
       H6 are not detected, and the snoops are answered from the tables.

Performance
-----------

These targets are measured at the ports.

.. list-table::
   :header-rows: 1
   :widths: 55 15 15 15

   * - Measure
     - Large
     - Small
     - Condition
   * - Fills per cycle, streaming misses to distinct lines
     - at least 0.36
     - at least 0.18
     - fill latency 40 cycles
   * - Loads per cycle, uniform random hits
     - at least 1.7
     - at least 0.95
     - core never stops
   * - Hit throughput with one missing snoop every 4 cycles
     - within 5%
     - within 5%
     - of the row above
   * - Cycles from a snoop's arrival to its SnpResp
     - at most 32
     - at most 32
     - REQ and DAT out without credits, notices stopped

The fill latency is counted from a read's transfer on REQ to the transfer of
its last data beat on DAT in. The snoop bound applies to every snoop that is
not a protocol error, since a dropped snoop gets no SnpResp.

