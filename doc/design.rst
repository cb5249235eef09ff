Merenguix-PTR design
====================

The gate is a single-clock pipeline at 390.625 MHz (2.56 ns). A lane carries a 32-byte message as four 64-bit beats, so it delivers at most one message every four cycles, and four order lanes together give one order per cycle. Work that touches one message runs per lane. Work on shared state runs in one serialized stream per source (orders, reports, market data). Every read-modify-write loop closes in one cycle, and hazards inside a pipeline are resolved by forwarding, never by a stall.

.. code-block:: text

   ord_in[i] -> mrg_ord_rx -> mrg_ref replica i -> mrg_collar -> mrg_leg lane part i --+
                                                                                     |
                         +-----------------------------------------------------------+
                         v
                      mrg_dec serializer (one order per cycle)
                         |  issue I
                         +--> mrg_oid   order port  --+
                         +--> mrg_thr                 +--> commit C = I + 9 (accept = AND of all checks)
                         +--> mrg_expo  order side  --+
                         +--> mrg_leg   shared part --+
                         |
                      mrg_dec release (pad to fixed latency) -> ord_out[i] / rej_out[i]

   rpt_in[j] -> mrg_exec deframe -> merge R -> mrg_oid report port (+ mrg_leg record) -> mrg_exec amounts -> mrg_expo report side

   md_in[m]  -> mrg_vol deframe -> merge U -> state read-modify-write -> variance -> mrg_band -> mrg_ref bands
                                           +-> mrg_luld status table -> collar -> mrg_ref plan entries

   s_axil    -> mrg_cfg -> instrument, account, session and class commits, kill, counters

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Placement
     - Job
   * - ``mrg_ord_rx``
     - per order lane
     - Deframing, field checks, malformed handling, ``tlast`` pacing, egress credit
   * - ``mrg_ref``
     - shared
     - Instrument static records and bands, one replica per order lane, class copy for market data
   * - ``mrg_collar``
     - per order lane
     - Band check, notional, fat-finger checks, lane reason
   * - ``mrg_leg``
     - lane part per order lane, shared part
     - Leg sequence, held legs and their results, timeout pacing, group totals, leg records and their free list
   * - ``mrg_dec``
     - shared
     - Serializer, commit decision, fixed-latency release, reject messages, egress buffers
   * - ``mrg_oid``
     - shared
     - Open-order table, duplicate IDs, lifecycle, both streams
   * - ``mrg_exec``
     - per report lane, then merged
     - Report deframing, merge, release and position amounts
   * - ``mrg_thr``
     - shared
     - Session and account token buckets
   * - ``mrg_expo``
     - shared
     - Account limits, reservations, released totals and position
   * - ``mrg_vol``
     - shared
     - Market-data merge, volatility state, re-band sweep
   * - ``mrg_band``
     - shared
     - Square root, class scaling, clamp, band write
   * - ``mrg_luld``
     - shared
     - Status table, auction collar, plan entry write
   * - ``mrg_cfg``
     - shared
     - AXI4-Lite registers, staged commits, counters, status

A small library sits beside them in ``rtl/lib``: the RAM wrapper (one read and one write port, mapped onto the ASAP7 register-file macros above 4,096 bits), its form with several read ports, a FIFO, the reset synchronizer and the reciprocal ROM.

The form with several read ports, ``mrg_ram_nr1w``, has the read timing of the RAM wrapper on every port. Up to 4,096 bits it holds one flop array with a read register per port. Above that it holds one copy of the array per read port, because each register-file macro has a single read port, and every copy takes every write.

Unit interfaces
---------------

Every unit takes the configuration record ``CFG`` and its request and response structs as type parameters, with the package types as defaults. Each interface is a valid strobe and a struct, presented in a fixed cycle relative to the message it belongs to. ``A`` is the arrival cycle, ``I`` the issue cycle, ``C = I + 9`` the commit cycle, ``R`` a report's merge cycle, ``U`` a market-data merge cycle and ``W`` the cycle of a configuration write, as defined in the interface specification.

.. list-table::
   :header-rows: 1

   * - Signal
     - From, to
     - Cycle
     - Content
   * - ``early``
     - ``mrg_ord_rx`` to ``mrg_collar``
     - cycle after the beat-1 transfer
     - Price and quantity, so the product starts before the last beat
   * - ``msg``
     - ``mrg_ord_rx`` to ``mrg_collar``, ``mrg_dec``, ``mrg_ref``
     - ``A + 1``
     - Decoded message, raw beats, kind, ``MALFORMED`` or ``FIELD`` reason, time and kill sampled in ``A``
   * - ``ref_rsp``
     - ``mrg_ref`` to ``mrg_collar``
     - ``A + 2``
     - Instrument record and band, read in ``A + 1``
   * - ``lane_res``
     - ``mrg_collar`` to ``mrg_dec``
     - ``A + 6``
     - Lowest lane reason (receive, kill, collar), notional, unit notional, tick size
   * - ``iss``
     - ``mrg_dec`` to ``mrg_oid``, ``mrg_thr``, ``mrg_expo``
     - ``I``
     - Serialized message. Kind is none for a message with a receive reason.
   * - ``iss_lane``
     - ``mrg_dec`` to ``mrg_oid``, ``mrg_expo``
     - ``I + 4``
     - The message's ``lane_res``
   * - ``look``
     - ``mrg_oid`` to ``mrg_expo``
     - ``I + 4``
     - Target found, live open quantity and unit notional
   * - ``*_reason``
     - ``mrg_oid``, ``mrg_thr``, ``mrg_expo`` to ``mrg_dec``
     - ``C``, combinational
     - Lowest failing reason of the unit, zero when it passes
   * - ``commit_valid``, ``commit_accept``
     - ``mrg_dec`` to ``mrg_oid``, ``mrg_thr``, ``mrg_expo``
     - ``C``, combinational
     - Units apply their update at the edge that ends ``C`` only when accept is set
   * - ``rpt``
     - ``mrg_exec`` to ``mrg_oid``
     - ``R``
     - Merged report
   * - ``rpt_res``
     - ``mrg_oid`` to ``mrg_exec``
     - ``R + 10``
     - Outcome, account, side, recorded tick and security, entry terms before and after the commit in ``R + 9``
   * - ``amt``
     - ``mrg_exec`` to ``mrg_expo``
     - ``R + 14``
     - Release and position change. ``mrg_expo`` places the write so that orders with ``I >= R + 16`` see it.
   * - ``cls_rd``
     - ``mrg_vol`` to ``mrg_ref``
     - ``U`` (address), ``U + 1`` (class)
     - Instrument class for a market-data operation
   * - ``vol_res``
     - ``mrg_vol`` to ``mrg_band``
     - ``U + 12``
     - Reference price, variance and class parameters of one operation
   * - ``band_wr``
     - ``mrg_band`` to ``mrg_ref``
     - ``U + 34``
     - Band written at the edge that ends ``U + 34``
   * - ``ins_wr``, ``acct_wr``, ``sess_wr``, ``sweep_trigger``
     - ``mrg_cfg`` to table owners
     - ``W + 1``
     - One-cycle commit strobe. Owners delay it to meet the visibility rules.
   * - ``class_tab``, ``kill_reg``
     - ``mrg_cfg``
     - new from ``W + 2`` and ``W + 1``
     - Class records and the ``CTRL.KILL`` bit

Memory reads follow the RAM wrapper: an address presented in cycle ``n`` returns data in cycle ``n + 1``, and a read in the same cycle as a write to the same address returns the old data. A read in cycle ``n`` therefore sees every write made in cycles up to ``n - 1``, and the units place their reads and writes on that rule to meet the visibility table of the interface specification.

Initialization
--------------

Each unit that holds a table in memory clears it after reset and raises its ``init_done_o``. The top level ANDs these into one ``init_done``, which releases the stream ``tready`` registers one cycle later and the commits that ``mrg_cfg`` holds back.

Register port
-------------

``mrg_cfg`` takes the write address and the write data each into a holding register, so they can come in either order or together, and performs the write in the cycle in which the second one is taken. ``awready``, ``wready`` and ``arready`` are registers. They reset low and rise at the first edge after the reset ends, so that no access is taken while the logic behind them is held. ``awready`` and ``wready`` fall from a write until its response has been taken, and ``arready`` falls from a read until its data has been taken. A commit during initialization keeps ``awready`` and ``wready`` low until its record has been written.

The staging registers, the commit strobes, the class table and the ``LEG_TIMEOUT`` delay are in ``mrg_cfg_stage``, and the register map is in ``mrg_cfg_pkg``. ``mrg_cfg`` keeps the AXI4-Lite channels, the address decode, the read multiplexer and the counters, so the counter array is still ``mrg_cfg.counter``.

Order lane
----------

``mrg_ord_rx`` assembles the four beats of a message, checks framing and fields at ``tlast`` and registers the decoded message into cycle ``A + 1``. Its ``tready`` is a register. A hold counter runs from every arrival up to the fourth cycle after it. While the hold runs, ``tready`` is low before the fourth beat of a message, so a four-beat message transfers its ``tlast`` in its arrival cycle. After a single message the fourth beat cannot come earlier anyway, and the rule only acts after a unit of several outcomes or a leg timeout expiry (see Order lane). A ``tlast`` on another beat cannot be known before it is taken. If it comes while the hold runs, which only a runt or an over-long message can do, it is taken into a one-beat input register and released in the cycle in which the hold ends, which is its arrival cycle, and ``tready`` stays low while the register is full. Before a first beat, ``tready`` also follows ``credit_ok`` from ``mrg_dec`` as it was one cycle earlier, and the credit slack of three messages covers that delay. Every other beat goes straight to the receiver, so neither the hold nor the input register adds a cycle to the pass latency.

``mrg_collar`` starts price times quantity as two 32x16 partial products in the cycle after the beat-1 transfer and holds the 64-bit product until the message arrives. The instrument record read in ``A + 1`` is registered in ``A + 3``, the three 32x16 products with the tick size are formed in ``A + 4``, the 80-bit notional is summed in ``A + 5``, and the 63-bit rule, the maximum notional and the lane reason are registered into ``A + 6``.

``mrg_ref`` keeps one replica of the instrument records and of the bands per order lane, and a class-only copy for market data. An instrument commit is written to every replica and to the class copy in ``W + 3``. The class copy forwards a commit written in the same cycle as its read, so a market-data operation with ``U = W + 3`` sees it.

Decision unit
-------------

The serializer is a multi-push, single-pop queue: a lane's message arriving in ``A + 1`` is issued directly when the queue is empty, and older messages are taken first otherwise. ``commit_accept`` is a registered lane-pass bit ANDed with the three unit reasons being zero, so nothing else sits on the loop. The reject reason and the counter event take the lowest nonzero code off the loop path. After the commit every outcome is delayed by ``3 - w``, so the outcomes of one arrival cycle line up in ``A + 15``. The raw beats are read from the lane's buffer in ``A + 17`` and pushed into the egress FIFO in ``A + 18``, and the first beat leaves in ``A + 20``. Each egress FIFO holds eight messages. ``credit_ok`` falls when a FIFO has less free space than the lane's messages in flight plus three.

Open-order table
----------------

``mrg_oid`` splits each entry by writer. The order half (ID, side, account, instrument, tick size, generation, terms as committed and request toggles) is written only at an order commit. The report half (generation seen, acknowledged, closed, fill and term updates, resolved toggles) is written only at a report commit. Each half is held in one RAM with a read port for each stream. A new occupant of a slot carries a new generation, so the report half left by the previous occupant is ignored and the order commit never writes the report half. Both streams read all four candidate sets one cycle after issue and forward every commit made since the read, so their checks in the commit cycle are exact.

Exposure and throttles
----------------------

``mrg_expo`` reads the account limits, the own-side reserved total and the order copy of the report-side row in ``I + 1``. The exact headroom (limit minus open, and the long or short limit adjusted by the position) is formed in ``I + 3``. For a replace, ``R_old`` and ``R_new`` are computed by pipelined 32x48 multipliers from ``I + 5`` and are registered into ``C``. In ``C`` each check is one carry-save level and one carry chain on the forwarded headroom, and the late accept only enables the write. Report amounts arrive in ``R + 14`` and are written into both copies of the report-side row in ``R + 16``. Back-to-back reports on one account are forwarded from two write registers.

``mrg_thr`` reads the arrival times late, in ``I + 5``, so only the commits of ``I + 4`` to ``I + 8`` are forwarded. Both outcomes of the commit in ``C - 1`` are prepared in ``I + 8``, and the accept only selects between them. Parameter commits are written in ``W + 2``.

``mrg_exec`` registers each lane's report in ``A + 1`` and merges in arrival and lane order into ``R``. From the table result in ``R + 10`` it forms both reservations and the position change from 16x16 partial products and delivers the amounts in ``R + 14``.

Multi-leg orders
----------------

A group enters the shared pipeline as one unit at the arrival ``A`` of its last leg and uses one serializer slot, one open-order lookup, one throttle read and one exposure read. Every cycle of single orders stays as above: issue ``I = max(A + 2, I_prev + 1)``, commit ``I + 9`` and first beat ``A + 20``. The new work sits in the lanes before the serializer, in parallel compares inside the existing commit loop, and in the report pipeline before ``R + 9``.

Interfaces
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - From, to
     - Cycle
     - Content
   * - ``leg``
     - ``mrg_ord_rx`` to ``mrg_leg`` lane part
     - ``A + 1``
     - ``ord_leg_t`` beside ``msg``: leg flag, index and count
   * - ``timeout``
     - ``mrg_ord_rx`` to ``mrg_leg`` lane part
     - ``E + 1``
     - Strobe for a timeout expiry in ``E``
   * - ``pace``
     - ``mrg_leg`` lane part to ``mrg_ord_rx``
     - ``A + 2``
     - ``leg_pace_t``: group open, and ``k`` of the lane's hold
   * - ``unit``
     - ``mrg_leg`` lane part to ``mrg_dec``
     - ``A + 1``, combinational
     - ``leg_unit_t``: the arrival completes a unit, its kind and ``k``, and beside it the bank of a group (``unit_bank``)
   * - ``grp_lane``
     - ``mrg_leg`` lane part to ``mrg_dec``, then to ``mrg_expo``
     - ``A + 6``, then ``I + 4``
     - ``grp_lane_t``: sides present and held totals of legs 0 to ``n - 2``
   * - ``grp_iss``
     - ``mrg_dec`` to ``mrg_oid``, ``mrg_thr``, ``mrg_expo``, ``mrg_leg``
     - ``I``
     - ``grp_iss_t``: group flag, tokens (``n``, or 1 for a single order) and the bank of the held legs
   * - ``leg_bank_req``
     - ``mrg_leg`` shared part to every lane part
     - ``C - 1``
     - ``leg_bank_req_t``: valid, issuing lane and bank of the group that commits next
   * - ``leg_bank_rsp``
     - lane part to ``mrg_leg`` shared part
     - ``C``, registered
     - ``leg_bank_rsp_t``: terms of held legs 0 to ``n - 2``, zero from every other lane
   * - ``leg_alloc``, ``leg_reason``
     - ``mrg_leg`` to ``mrg_oid``, ``mrg_dec``
     - ``C``
     - Head of the free list (a register) and ``GROUP_FULL``
   * - ``leg_order``
     - ``mrg_leg`` to ``mrg_oid``
     - ``C``
     - ``leg_order_wr_t``: order half of the group in its commit, before the accept
   * - ``rpt_leg``
     - ``mrg_exec`` to ``mrg_oid``
     - ``R``
     - Leg index of the report, beside ``rpt``
   * - ``leg_rpt_req``
     - ``mrg_oid`` to ``mrg_leg``
     - ``R + 3``
     - ``leg_rpt_req_t``: group hit, record index, filled leg and the report's ID
   * - ``leg_rpt_rsp``
     - ``mrg_leg`` to ``mrg_oid``
     - ``R + 8``
     - ``leg_rpt_rsp_t``: both halves of the record, forwarded up to the commits of ``R + 7``
   * - ``leg_report_wr``
     - ``mrg_oid`` to ``mrg_leg``
     - ``R + 9``
     - ``leg_report_wr_t``: new report half, and the free flag when the group closes
   * - ``grp_rpt_res``
     - ``mrg_oid`` to ``mrg_exec``
     - ``R + 10``
     - ``grp_rpt_res_t`` beside ``rpt_res``: per leg side, unit notional and released quantity
   * - ``grp_amt``
     - ``mrg_exec`` to ``mrg_expo``
     - ``R + 14``
     - ``grp_amt_t``: releases on both sides and the position change

Order lane
~~~~~~~~~~

``mrg_ord_rx`` decodes the leg index and count with the other fields at ``tlast`` and registers them into ``A + 1``. A leg with index 0 and a count outside 2 to 4 is a ``FIELD`` reject in the lane.

The hold counter still loads three at every arrival. In ``A + 2`` the lane part returns ``k`` for that arrival, and the counter is extended by ``4(k - 1)``, so the hold ends in ``A + 4k``. The registered ``tready`` is computed from the next beat count and the next value of the hold counter, and is low when three beats of the current message have been taken and the hold still runs. ``tready`` for ``A + 4`` is computed in ``A + 3``, when the extension is already in the counter, so the fourth beat of the next message transfers no earlier than ``A + 4k`` for every ``k``. A four-beat message sent right behind the unit therefore sees ``4(k - 1)`` cycles of backpressure before its fourth beat and arrives with its ``tlast`` transfer. A runt's ``tlast`` is still held in the input register until ``A + 4k``, and the ``tlast`` of a longer message comes after the hold, unless the message was part way in when a leg timeout expired.

The timeout counter also lives in ``mrg_ord_rx``, because only the receiver sees its own ``tready`` and the ``tlast`` transfers of the port in the same cycle. It clears at every arrival and counts cycles with the ``tready`` register high. It expires in a cycle with ``tready`` high and no ``tlast`` transfer, when the lane part reports the group open and the count with this cycle reaches ``max(LEG_TIMEOUT, 4)``. The register comes from ``mrg_cfg`` delayed to ``W + 3``. An expiry is treated as an arrival: the hold counter loads, the counter clears and a ``timeout`` strobe goes to the lane part in ``E + 1``. Beats of the next message taken before the expiry count, so its fourth beat also waits for the end of the hold in ``E + 4k``. The group-open flag is only known from ``A + 2``, but the minimum of four keeps an expiry out of ``A + 1`` to ``A + 3``.

Lane part of mrg_leg
~~~~~~~~~~~~~~~~~~~~

The lane part keeps the group header (open flag, count, index expected, session, account, ID) in registers. In ``A + 1`` it compares the registered message with the header (one 64-bit and a few short equalities), classifies the arrival by the table in the interface specification and drives ``unit`` to the serializer in the same cycle. It registers the new header and ``pace`` into ``A + 2``.

Held legs are written into one of two banks per lane. A bank is taken by a group at its leg 0 and released after its commit, and the next group uses the other bank, so a bank is never rewritten before the commit that reads it. The commit reads the bank in ``C - 1``, at most ``A + 13`` for a group whose last leg arrives in ``A``. The earliest rewrite is at the end of ``A + 17``: the next leg 0 can arrive in ``A + 8`` and time out in ``A + 12`` with ``LEG_TIMEOUT`` at its minimum of 4, and the leg 0 after it then arrives in ``A + 16`` and writes the bank in ``A + 17``. ``mrg_leg_lane`` asserts that a bank is never opened while its group still waits for the bank read. Each held leg stores its side and quantity from ``msg`` in ``A + 1`` and its tick size and unit notional from ``lane_res`` in ``A + 6``. Its notional and lane reason are not stored, but update the bank's lowest reason and the buy or sell held total in ``A + 7``, with a 65-bit add.

For the unit's last message the lane part passes the collar's ``lane_res`` to ``mrg_dec`` in ``A + 6`` with the reason replaced by the lowest of the held reason and its own, and with ``grp_lane`` from the bank. Leg ``n - 2`` arrives by ``A - 4``, so its result is in the bank by ``A + 3``, before the last leg's result is passed on. For a broken sequence the lane part forces the reason to ``LEG_SEQUENCE``, and for a timeout it produces the lane result itself in ``E + 6`` from a short delay line. The collar's results of held legs go only into the bank, so ``mrg_dec`` receives one lane result per unit. ``grp_lane`` carries the sides present among the held legs and their totals only; the last leg's side and notional are in the unit's own ``lane_res``.

A tag line of five registers carries each arrival from ``A + 1`` to ``A + 6``: whether the message is held and in which bank and leg slot, or passed on as the last message of a single, group, broken or timeout unit. The banks alternate at every leg 0 that opens a group, whether the group later completes, breaks or times out. The lane part also gives ``open`` for ``STATUS.GROUP_OPEN``: the next state of its open flag, which is high exactly in the cycles from ``A + 1`` of leg 0 up to and including the arrival of the unit, so ``mrg_cfg`` registers it as the state of the cycle in which a read address is accepted.

Bank read port
^^^^^^^^^^^^^^

The shared part reads the held legs of a group from the lane part one cycle ahead of the commit. ``mrg_dec`` takes the bank of the group from ``unit_bank`` in ``A + 1`` and issues it in ``grp_iss.bank``. ``mrg_leg`` carries it with the issuing lane to ``C - 1`` and drives ``leg_bank_req`` (``leg_bank_req_t``: valid, lane and bank) to every lane part. The lane part whose number matches registers the terms of its held legs into ``leg_bank_rsp`` (``leg_bank_rsp_t``), and every other lane part registers zero, so ``mrg_top`` combines the lanes with an OR. In ``C``, ``legs[j]`` holds side, tick size, unit notional and quantity of held leg ``j``, valid for ``j`` from 0 to ``n - 2`` with ``n`` from ``grp_iss.tokens``. The response leaves a register, so the path into the leg record write at the end of ``C`` is the OR of the lanes and the leg select, and nothing is added to the commit loop. The bank holds its contents until the group after next on that lane writes leg 0, no earlier than the end of ``A + 17``. Both types are in ``mrg_pkg`` and are type parameters of ``mrg_leg`` and ``mrg_leg_lane`` (``bank_req_t``, ``bank_rsp_t``).

Serializer and release
~~~~~~~~~~~~~~~~~~~~~~

``mrg_dec`` enters one serializer candidate per ``unit`` strobe instead of one per message. Held legs do not enter the queue, and a timeout enters without a message. The wait bound of three is kept, because every lane gives at most one unit per four cycles. The issue record of a group is built from its last leg (session, account, ID and ``time_ns``) with kind new and ``grp_iss``, and a broken or timeout unit issues with kind none and its reason. A group whose last leg already carries a lane reason (``MALFORMED`` or ``FIELD``) issues with kind none and no group fields in ``grp_iss``, as a faulty single message does, because its session and account can be out of range. That reason is below every commit check, so the outcome does not change.

Every message, held legs included, is written into the lane's raw buffer in ``A + 1``, and the slot pointer advances per message. A unit's messages therefore occupy consecutive slots, and the track record carries the first slot and ``k``. The pad line is unchanged and brings each unit's outcome to ``A + 17``. There a per-lane release counter reads slot ``first + i`` in ``A + 17 + 4i`` and pushes outcome ``i`` into the egress FIFO in ``A + 18 + 4i``, with the unit's accept and reason. The counter is free again before the next unit reaches ``A' + 17``, since ``A' >= A + 4k``. At most five messages of a lane sit between ``msg`` and the push, so the eight raw slots and eight egress entries are enough.

The flight counter already counts from ``msg`` to the push, so held legs count as in flight with no change, and ``credit_ok`` keeps its threshold of three.

The serializer's unit record keeps the first slot (the slot of the unit's last message minus ``k - 1``, or the next free slot minus ``k`` for a timeout, which has no message), ``k``, the group, broken and timeout flags and the bank. The release counter of a lane loads from the pad line's last stage in ``A + 17`` with the slot after the first, ``k - 1`` outcomes to go and a wait of three cycles, and reads the next slot each time the wait runs out, so the raw read and the push of outcome ``i`` fall in ``A + 17 + 4i`` and ``A + 18 + 4i``. Every outcome of a unit carries the unit's accept and reason.

At the commit, ``commit_accept`` becomes the registered lane pass ANDed with four unit reasons being zero, the fourth being ``leg_reason``. The reason path drops the exposure reason when the open-order reason is ``GROUP_REPLACE``, because ``mrg_expo`` checks a replace against terms that a group entry does not have. The counter event adds ``cnt_grp_ev_t`` with ``k`` and the group flags.

Open-order table
~~~~~~~~~~~~~~~~

A group entry uses the order half of a single order with fields that a group leaves unused. The committed quantity is zero, which marks the entry as a group, since no accepted single order has a zero quantity. The leg record index and generation sit in the low bits of the committed unit notional, and side, instrument and tick size are zero. ``oid_group_order``, ``oid_is_group`` and ``oid_group_ref`` in ``mrg_oid_pkg`` build and read this form, so the RAM layout is unchanged.

On the order port a group is a new order for ``DUPLICATE``, ``TABLE_FULL`` and the choice of slot. Its order-half write takes the record reference from ``leg_alloc``, which is a register, so the write data is ready before ``C`` and nothing is added to the loop. A replace that finds a group entry returns ``GROUP_REPLACE`` in place of ``MISMATCH``, ``PENDING`` and ``BUSY``. A cancel of a group toggles its cancel request as for a single order.

On the report port the stage-3 view, brought up to date with the order commits of ``R + 1`` and ``R + 2`` and the report commits up to ``R + 3``, gives the entry and, for a group, ``leg_rpt_req`` to ``mrg_leg``. The record is read in ``R + 3`` with data in ``R + 4``. ``mrg_leg`` forwards into it every report-half write of ``R + 3`` to ``R + 7``, matched by record index, and every order-half write of a group accepted in ``R + 3`` to ``R + 7``, matched by the report's ID. The ID is used because a group accepted after the lookup is not in the request, and its record index is only known from its own commit. Such a group replaces the record and marks the report half as a previous occupant's, as the open-order view does for the entry.

The commit stage evaluates the report in ``R + 8`` for both outcomes of that cycle's order commit and selects in ``R + 9``, as for a single order, so ``leg_rpt_rsp`` is presented in ``R + 8``. The two writes of ``R + 8`` are forwarded inside ``mrg_oid_commit``: the record's report-half write of the report that commits in ``R + 8``, matched by the entry's record index, and, for the accepted outcome, a group accepted in ``R + 8`` under the report's ID, whose record comes from ``leg_order`` with every leg untouched. The evaluation of a group entry (``oid_group_report_eval``) takes the record: a fill is expected when the leg index is below ``n`` and the leg is not done, its remaining quantity falls by ``min(q, Qj)`` or to zero, and the group closes on a cancelled report, a rejected new request or a full fill that leaves every leg done. The record's report half is a read-modify-write loop of one cycle beside the entry's own, with the same saturating subtract.

Shared part of mrg_leg
~~~~~~~~~~~~~~~~~~~~~~

The leg table is split by writer. The order half (``leg_order_t``, 456 bits, stored in 428 bits small and 440 large) is written only at a group commit and read only by the report stream, so it needs one copy. The report half (``leg_report_t``, 133 bits) is written only at a report commit. Both use the RAM wrapper, with 1,024 entries in the small build and 8,192 in the large. A new occupant carries the other generation, so the report half of the previous group is ignored until the first report of the new one.

At a group commit the order half is written from the lane's bank (legs 0 to ``n - 2``) and from the last leg's side and quantity (from ``iss``) and tick size and unit notional (from ``iss_lane``), piped to ``C``. The bank is requested in ``C - 1`` with the issuing lane and the bank carried by ``grp_iss``, which the serializer takes from the lane part's ``unit``, and the lane part returns its legs from a register in ``C``. The bank is complete by ``A + 7`` and not rewritten before the commit, so the request can be made at any time in between.

The free list is a FIFO of ``leg_ref_t`` in a RAM with a read-ahead queue of two registers (head and next). A read is issued in every cycle in which the RAM is not empty and the queue, counting the read in flight and the pop of this cycle, has fewer than two entries. This keeps the head valid for one commit per cycle. The commit tests the head's valid bit, and ``GROUP_FULL`` is that bit inverted. A record freed by the report commit in ``R + 9`` is written to the RAM in that cycle, read in ``R + 10`` and registered in ``R + 11``, so a group can take it from ``R + 12``, which is the visibility rule of the specification. The record must not be bypassed into the queue earlier, or a group would pass where the model expects ``GROUP_FULL``. The initialization sweep writes every index into the RAM with generation 1 and primes the queue, and the leg count (``LEG_RECORDS``) never exceeds the instrument count, so the sweep bound is unchanged. ``LEG_FREE`` is a counter that falls at an accepted group commit and rises in ``R + 12`` of a freeing report. The same sweep writes every report half with generation 0, so the first occupant of a record never claims it. The head is valid exactly when ``LEG_FREE`` is not zero, and ``mrg_leg`` asserts this in every cycle after the initialization. Because the pop is the accepted commit, the list's read enable follows ``commit_accept``, which settles late in ``C``.

Throttles and exposure
~~~~~~~~~~~~~~~~~~~~~~

``mrg_thr`` receives the token count ``m`` in ``I`` and carries it with the parameters. Each bucket forms ``m * T`` and ``(m - 1) * T`` with a shift and an add into ``I + 7``, and the limit ``t + B - (m - 1) * T`` into ``I + 8``. The limit is kept signed and two bits wider than a time, because it can be negative. In ``I + 8`` both prepared outcomes compare the forwarded ``TAT`` against that limit and add ``m * T`` to ``max(TAT, t)``, so the loop holds the same compare and add as for single orders and the accept still only selects between them.

``mrg_expo`` reads both reserved totals of the account for a group in ``I + 1`` (the buy and sell RAMs are separate, so only the read enables change) and forms exact headroom for all four limits in ``I + 3``. In ``I + 4`` it adds the last leg's notional from ``iss_lane`` to its side of ``grp_lane``, and registers both totals and the 63-bit overflow as ``MAX_NOTIONAL`` into ``I + 5``. In ``C`` the four compares (open buy, long, open sell, short) run in parallel, each one carry-save level and one carry chain as today, and a side with no leg is masked by a flag registered before the loop. The previous commit is forwarded per side, because a group changes both totals of its account in one cycle, and an accepted group writes both reserved RAMs. A commit is forwarded to every younger order of the same account on each side that it wrote, whatever that order's own side, so that only the late accept meets the key compare. A single order reads and writes only its own side and ignores the other side's forwarded sum.

Report amounts
~~~~~~~~~~~~~~

For a group, ``mrg_oid`` delivers the released quantity ``Qj_before - Qj_after`` of every leg with its side and unit notional in ``R + 10``, and the filled leg's side and tick size in the single-order fields. ``mrg_exec`` multiplies each leg's released quantity by its unit notional with four copies of the existing 32x48 partial-product multiplier in its existing stages, sums each side of up to four products in the last stage and delivers ``grp_amt`` with the unchanged position change in ``R + 14``. ``mrg_expo`` writes both released totals and the position of the account's report-side row in ``R + 16``, as for a single report, so the visibility rule ``I >= R + 16`` holds for groups too.

``grp_amt`` has its own valid strobe beside the single-order ``amt``, and the two are never valid in one cycle. ``mrg_exec_amt`` raises the one that matches the ``group`` flag of ``grp_rpt_res``. At its input ``mrg_expo_rpt`` turns a single report into the same two-sided form, with zero on the other side, so one row update with two 64-bit adds serves both kinds of report.

Registers
~~~~~~~~~

``mrg_cfg`` delays ``LEG_TIMEOUT`` by two registers after its staging register, so that the value on ``leg_timeout`` changes in ``W + 3``. ``LEG_FREE`` and ``STATUS.GROUP_OPEN`` are read from ``mrg_leg`` in the cycle in which the read address is accepted, as ``STATUS`` is. The counter event is registered once, with ``cnt_grp_ev_t`` beside it. At one commit ``ORD_ACCEPTED`` or ``ORD_REJECTED`` and the ``REJECT_c`` of its reason grow by the unit's ``k``, and ``GRP_BROKEN`` counts a unit flagged as broken or as timed out, so it also counts a timeout unit that carries only the timeout flag.

Cycle summary
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Cycle
     - Group step
   * - ``Aj + 1``
     - Leg ``j`` classified, held in its bank (side, quantity)
   * - ``Aj + 6``, ``Aj + 7``
     - Leg ``j`` result into the bank, held reason and total updated
   * - ``A + 1``
     - Last leg classified, ``unit`` to the serializer, raw beats in their slot
   * - ``A + 6``
     - Group lane result with ``grp_lane``
   * - ``I``
     - Issue with ``grp_iss``
   * - ``I + 1`` to ``I + 5``
     - Lookup, both account rows, headroom, totals, ``m * T``
   * - ``C = I + 9``
     - One commit: entry, leg record, free-list pop, throttles, both reservations
   * - ``A + 17 + 4i``, ``A + 18 + 4i``
     - Raw read and egress push of outcome ``i``
   * - ``R + 3`` to ``R + 9``
     - Report: record read, forwarding, leg update and close
   * - ``R + 10`` to ``R + 14``
     - Per-leg release products and side sums

Positions across venues
-----------------------

Share limits per security add one shared unit, ``mrg_pos``, beside ``mrg_expo``. It holds the share totals of every security and adds its compares to the one commit loop. Every other change is a field carried along an existing pipeline: the security number in the instrument record, a second dependent read per lane in ``mrg_ref``, the share terms of a unit from the lane part of ``mrg_leg``, the security recorded in the open-order entry and the leg record, and the share amounts of a report beside its currency amounts.

Interfaces
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - From, to
     - Cycle
     - Content
   * - ``sec_wr``
     - ``mrg_cfg`` to ``mrg_ref``
     - ``W + 1``
     - ``sec_wr_t``: committed security limits record, written to every lane replica in ``W + 4``
   * - ``sec_rsp``
     - ``mrg_ref`` to ``mrg_leg`` lane part
     - ``A + 3``
     - ``sec_lim_t`` of the security that the record read in ``A + 1`` returned, read in ``A + 2``
   * - ``ref_rsp.instr.security``
     - ``mrg_ref`` to ``mrg_leg`` lane part
     - ``A + 2``
     - Security of the arriving message's instrument
   * - ``pos_lane``
     - ``mrg_leg`` lane part to ``mrg_dec``
     - ``A + 4``, registered
     - ``pos_lane_t`` of the unit completed in ``A`` (or of the timeout unit of ``E``, with no leg valid), with ``pos_valid``
   * - ``iss_pos``
     - ``mrg_dec`` to ``mrg_pos``, ``mrg_oid``, ``mrg_leg``
     - ``I + 2``
     - ``pos_lane_t`` of the issued unit. No leg is valid for a cancel or a unit issued with kind none.
   * - ``pos_reason``
     - ``mrg_pos`` to ``mrg_dec``
     - ``C``, combinational
     - ``POSITION_LONG``, ``POSITION_SHORT`` or zero
   * - ``rpt_ins_rd``
     - ``mrg_exec`` to ``mrg_ref``
     - ``R + 1`` (address), ``R + 2`` (data)
     - ``ins_rpt_t`` of an outside fill's instrument from the report copy
   * - ``pos_amt``
     - ``mrg_exec`` to ``mrg_pos``
     - ``R + 14``
     - ``pos_amt_t``: share release per leg table and the position change
   * - ``snap_req``
     - ``mrg_cfg`` to ``mrg_pos``
     - ``T + 1``
     - ``pos_snap_req_t``: strobe and security of a ``SEC_READ`` accepted in ``T``
   * - ``snap_rsp``
     - ``mrg_pos`` to ``mrg_cfg``
     - ``X + 3``
     - ``pos_snap_rsp_t`` of the table read in ``X``. ``mrg_cfg`` loads the snapshot registers at the end of that cycle, which is the write's ``W``, and raises ``bvalid`` in the next.

The merged report of an outside fill is not passed to ``mrg_oid``: ``rpt_valid`` stays low in its merge cycle, so the open-order table sees an idle slot and ``rpt_res_valid`` is low in ``R + 10``. ``mrg_exec`` carries the fill and its instrument read to ``R + 10`` and forms the result there itself, as an applied fill with no terms or as a drop, so the currency position change of ``amt`` and the counter event follow the usual report path.

Lane path
~~~~~~~~~

``mrg_ref`` stores the security of an instrument record in ``log2(S)`` bits, so the security is reduced modulo the security count ``S`` when the record is written, and ``ref_rsp.instr.security`` carries zero upper bits. Each order lane has its own replica of the security limits table with ``S`` rows. ``sec_wr`` passes three registers and is written to every replica in ``W + 4``. In ``A + 2`` each lane reads its replica at the security that the instrument read of ``A + 1`` returned, and ``sec_rsp`` leaves the RAM in ``A + 3``. That read sees the writes up to ``A + 1``, so an arrival with ``A >= W + 3`` gets the new limits. The report copy holds the valid flag, the tick size and the reduced security of every instrument. It is written with the lane replicas in ``W + 3`` and read by ``rpt_ins_rd`` in ``R + 1``, so an outside fill with ``R >= W + 3`` sees the commit and one with ``R = W + 2`` does not. The initialization sweep clears the limits replicas and the report copy together with the instrument tables, in ``max(instruments, securities)`` cycles.

The lane part of ``mrg_leg`` carries the side, quantity and kind of each arrival from ``A + 1``, registers the security in ``A + 2`` and forms the leg's terms from ``sec_rsp`` in ``A + 3``. These are the check flag (``ENABLE``), the security, the side, the quantity, and the maximum short for a sell or the maximum long for a buy. A held leg writes its terms into its slot of a single set of three slots per lane. A unit takes the held slots below its last leg and the terms of the arriving leg, and in the same cycle six pairwise compares of security and side and a four-input add per leg form each leg's total. ``pos_lane`` is registered into ``A + 4``. One set of slots is enough, because the group reads them in ``A + 3`` and the next leg 0 arrives no earlier than ``A + 8``. The lane part asserts that every slot a group reads was written by a leg of that group.

.. list-table::
   :header-rows: 1

   * - Unit
     - Legs valid in ``pos_lane``
   * - New order or replace
     - Leg 0, with the total equal to its quantity
   * - Group whose last leg has no receive reason
     - Legs 0 to ``n - 1``
   * - Cancel, message with a receive reason, broken sequence
     - None
   * - Timeout (``pos_lane`` in ``E + 4``)
     - None

A held leg with a receive reason keeps its terms, because that reason already fails the group in the lane result.

``mrg_dec`` keeps the last ``pos_lane`` of each lane and presents it as ``iss_pos`` in ``I + 2``. When the unit issues in ``A + 2``, its terms arrive in that same cycle and pass straight through. The lane's next unit brings its terms no earlier than ``A + 8``, which is after ``I + 2 <= A + 7``, so the held value is never overwritten before it is used. ``iss_pos`` is zero for a cancel and for a unit issued with kind none. In ``C``, ``commit_accept`` also requires ``pos_reason`` to be zero, and the reported reason is the lowest nonzero reason of all units. When the open-order reason is ``GROUP_REPLACE``, the exposure and share reasons are dropped, since a replace of a group gets neither check.

Placement of the share tables
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``mrg_pos`` reads its order ports in ``I + 2`` with the securities of ``iss_pos``. A read in ``I + 2`` sees the writes of cycles up to ``I + 1``, so the report-side writes are placed at the end of ``R + 17`` to meet ``I >= R + 16``, and the order commits of ``I + 2`` to ``I + 8`` are forwarded. The share read uses the leg-3 ports in the first cycle ``X`` from ``T + 2`` on in which the unit at the read stage has no leg 3, which comes within four cycles, and so sees the order commits up to ``X - 1 = W - 4`` and the reports with ``R + 17 <= X - 1``.

Report path and registers
~~~~~~~~~~~~~~~~~~~~~~~~~

``mrg_exec_rx`` decodes an outside fill at its first beat: the side from bit 8, the account and the instrument, and it fills ``sell``, ``account`` and ``instrument`` of ``rpt_iss_t``, which stay zero for every other type. The account and instrument are compared with the build's counts there, and the price and quantity are checked as for a fill, so an outside fill is malformed only for what the message shows and takes its merge slot like any other report. The merge is unchanged.

``mrg_exec`` keeps an outside fill off ``rpt_valid`` and reads its instrument from the report copy in ``mrg_ref`` with ``rpt_ins_rd`` in ``R + 1``. The response of ``R + 2`` and the fill's side, account, price and quantity ride a delay line to ``R + 10``, where the fill takes the place of the empty table result. It becomes an applied fill with the instrument's tick size and security and no terms, so the currency release is zero and ``amt`` carries ``q * p * t`` in ``R + 14``, or, when the instrument is not valid, a result with outcome unknown. ``mrg_exec`` asserts that ``rpt_res_valid`` follows ``rpt_valid`` by exactly ten cycles and never falls in the slot of an outside fill. The counter event of every report, outside fills included, is presented in ``R + 10`` as before, with ``rpt_outside`` set for an outside fill.

``mrg_exec_amt`` forms ``pos_amt`` beside ``amt`` and ``grp_amt`` in the same four stages, with no multiplier:

* A single order releases ``S_before - S_after`` on leg 0 with ``S = max(Ql, Qp)`` while a replace is pending and ``S = Ql`` otherwise. These are the quantity operands of the currency reservation, which ``R + 11`` already holds, and the subtraction is registered into ``R + 12``. The table presents zero terms after a report that closes an order, so ``S_after`` is zero there.
* A group releases ``released_qty`` of leg ``j`` on ``legs[j]``, with that leg's security and side.
* A fill moves the position by ``q`` on the recorded security and side. For a group fill these are the filled leg's, selected from ``grp_rpt_res`` by the leg index that ``mrg_exec`` carries from the merge, and for an outside fill they are the instrument's security and the message's side.

A leg is valid only when its release is not zero, and ``pos_amt_valid`` is raised only for an applied report that releases shares or moves a position, so an acknowledgement or a replace that does not lower the reservation presents nothing to ``mrg_pos``.

``mrg_cfg`` adds ``SECURITIES``, ``INS_SECURITY`` (16 bits into ``ins_wr.instr.security``, reduced by the table owner) and the ``SEC_`` registers. The staging registers and both new strobes are in ``mrg_cfg_stage``. ``SEC_COMMIT`` and ``SEC_READ`` are two more commit kinds, so both wait for the end of the initialization as the other commits do. A commit presents ``sec_wr`` in ``W + 1`` unless the index is at or above the build's count. A ``SEC_READ`` accepted in ``T`` presents ``snap_req`` in ``T + 1``, or in the cycle after the initialization ends when it was written during it, and keeps ``awready``, ``wready`` and ``bvalid`` low until ``snap_rsp`` arrives. The snapshot registers are loaded at the end of that cycle and ``bvalid`` rises in the next. For an index past the count the request names security 0 and the registers load zero, so the timing is the same. ``mrg_cfg`` asserts that the response comes between five and ``SnapBound`` cycles after the cycle before the request. Counters 12 and 13 count outside fills by their outcome, and ``REJECT_c`` runs to ``c = 25``.

.. list-table::
   :header-rows: 1

   * - Port
     - Unit
     - Cycle
     - Content
   * - ``rpt_ins_rd_valid_o``, ``rpt_ins_rd_instrument_o``
     - ``mrg_exec``
     - ``R + 1``
     - Read of the report copy for an outside fill
   * - ``rpt_ins_i``
     - ``mrg_exec``
     - ``R + 2``
     - ``ins_rpt_t`` of that instrument
   * - ``cnt_outside_o``
     - ``mrg_exec``
     - ``R + 10``, with ``cnt_valid_o``
     - ``cnt_ev.rpt_outside``
   * - ``pos_amt_valid_o``, ``pos_amt_o``
     - ``mrg_exec``, ``mrg_exec_amt``
     - ``R + 14``
     - ``pos_amt_t``
   * - ``res_leg_i``
     - ``mrg_exec_amt``
     - ``R + 10``
     - Filled leg of a group fill, beside ``res_i``
   * - ``sec_wr_valid_o``, ``sec_wr_o``
     - ``mrg_cfg``, ``mrg_cfg_stage``
     - ``W + 1``
     - ``sec_wr_t``
   * - ``snap_valid_o``, ``snap_o``
     - ``mrg_cfg``, ``mrg_cfg_stage``
     - ``T + 1``
     - ``pos_snap_req_t``
   * - ``snap_valid_i``, ``snap_i``
     - ``mrg_cfg``
     - ``W``
     - ``pos_snap_rsp_t``

Three unit testbenches cover this part, with expected values taken from the specification:

* ``tb_mrg_exec_amt`` checks ``pos_amt``, ``amt`` and ``grp_amt`` against the report tables: fills that meet a pending replace, a full fill with a replace down pending, replaced and rejected replaces both ways, per-leg group releases and outside fills, then 20,000 random reports.
* ``tb_mrg_exec`` (one lane) and ``tb_mrg_exec_large`` (four lanes) send reports, outside fills and malformed messages, with a table result ten cycles after each merged report and an instrument read stub. They check the merge cycles, the instrument read, the counter event and the amounts of every outside fill.
* ``tb_mrg_cfg`` checks the new registers, the commit strobes, share reads at every response delay from five to ten cycles, past the count and during the initialization, and counters 12, 13, 56 and 57.

The share path through ``mrg_pos`` and the top level is not covered by these benches.

Recorded securities
~~~~~~~~~~~~~~~~~~~

``mrg_oid`` and the shared part of ``mrg_leg`` record the security of every open order and leg at its commit, so that a replace and every later report use the security that the order was checked and reserved on.

.. list-table::
   :header-rows: 1

   * - Port
     - Unit
     - Cycle
     - Content
   * - ``iss_pos_valid_i``, ``iss_pos_i``
     - ``mrg_oid``, ``mrg_leg``, inputs
     - ``I + 2``
     - ``iss_pos`` of the issued unit. ``mrg_oid`` takes the security of leg 0, ``mrg_leg`` that of every valid leg.
   * - ``rpt_res_o.security``
     - ``mrg_oid``
     - ``R + 10``
     - Recorded security of a single order. For a group it is the filled leg's, as are the side and tick size.
   * - ``grp_res_o.legs[j].security``
     - ``mrg_oid``
     - ``R + 10``
     - Security of leg ``j`` from the leg record
   * - ``rpt_rsp_o.order.securities``
     - ``mrg_leg``
     - ``R + 8``
     - Securities of the record, forwarded as the rest of the order half

Both units carry the securities from ``I + 2`` to the commit in registers of ``log2(S)`` bits, where ``S`` is the build's security count. A single order records its security in the request part of its entry, which every later write of the order half carries along unchanged, and a group entry records zero. The request part is used because the fixed part of the large build is 186 bits wide, and 12 more bits would need a fourth macro column in each of its 32 arrays. The request word grows from 82 bits to 91, 94 and 86 bits in the small, large and reduced builds and keeps its macros.

A replace compares the security of its own arrival with the recorded one beside the side, account and instrument, in the evaluation stage before the commit loop, so the loop is unchanged. A target committed between the lookup and the replace reaches the compare through the same forwarding as its other fields. A replace of a group fails ``GROUP_REPLACE`` before the compare can apply.

``mrg_leg`` writes the securities of the valid legs into the order half at the group's commit. The security of every leg at or past the group's count ``n`` is written as zero, whatever ``iss_pos`` carries for it, so it reads as zero in ``leg_order``, in ``leg_rpt_rsp`` and in ``grp_rpt_res.legs[j]``, and ``rpt_res.security`` is zero for a group report on leg ``j`` from ``n`` to 3. ``leg_order_t`` grows by 64 bits to 456, but the RAM word holds ``log2(S)`` bits per leg and grows from 392 bits to 428, 440 and 408 bits, within the macros of every build. The order-half writes forwarded to a report (in ``mrg_leg`` for groups accepted in ``R + 3`` to ``R + 7``, and from ``leg_order`` in ``mrg_oid_commit`` for ``R + 8``) carry the securities with the rest.

When a report closes a single order, ``rpt_res`` shows ``live_after``, ``pend_after`` and ``pending_after`` as zero, so the reservation after the report is zero and the release is the whole reservation before it. An unexpected report shows its before terms again as after terms and releases nothing. A group result carries no single-order terms, and ``grp_res`` releases every leg's remainder when the group closes.

Share tables (mrg_pos)
~~~~~~~~~~~~~~~~~~~~~~

Every table has one writer and is held in the RAM wrapper, with one entry per security (512 in the small build, 4,096 in the large), and the initialization sweep clears all of them in ``S`` cycles:

.. list-table::
   :header-rows: 1

   * - Table
     - Writer
     - Read ports
   * - Reserved buy and reserved sell of leg table ``j``, 64 bits each
     - Leg ``j`` of an accepted order commit, on the leg's side
     - Four, port ``k`` read at the security of leg ``k`` (``mrg_pos_ord``)
   * - Released buy and sell of leg table ``j``, one 128-bit row
     - Leg ``j`` of a report
     - Four order ports and the report port (``mrg_pos_rpt``)
   * - Position, 64 bits signed
     - The report's position change
     - Four order ports and the report port

That is 8 reserved, 4 released and one position RAM. In the small and large builds they map onto register files, so they hold 32, 20 and 5 copies of their arrays, one per read port. Reserved and released totals count modulo ``2^64``, so the open buy of a security is ``sum_j reserved_buy_j - sum_j released_buy_j`` modulo ``2^64``, and it is exact because it stays below ``2^62``, which the unit asserts at every read. Only the sums are used, so one table may run ahead of another modulo ``2^64``.

A leg checks only its own side, so the side is chosen at the read and the commit holds four compares, one per leg. The commit of each cycle is matched against every leg of every younger unit from ``I + 3`` to ``I + 8``, by security and side, on every leg of the commit that reserves. The sum of the matching amounts (up to four quantities) is registered without the accept, and one hit flag per leg takes the accept at one AND gate, as in ``mrg_expo``. A unit in ``I + 2`` has its keys only at the input ports, so the commit of that cycle is kept in registers with its accept and matched in ``I + 3`` against the registered keys instead. The hits of ``I + 3`` to ``I + 7`` are added into a window per leg, the hit of ``I + 8`` is folded with the window into the headroom, and the hit of ``C`` stays in the loop. The reserved write of leg ``j`` needs its own table's total at its security and side: the leg's own read port of that table gives it in ``I + 3``, and a second window gathers the commits whose leg ``j`` wrote the same row. The late accept only enables the writes and takes the forwarded sums into the hit flags.

.. list-table::
   :header-rows: 1

   * - Cycle
     - ``mrg_pos`` order stream
   * - ``I``
     - Kind and group flag
   * - ``I + 2``
     - ``iss_pos``: each present leg reads port ``k`` of every table at its security, the reserved tables on its side only
   * - ``I + 3``
     - Four reserved totals less four released totals of the leg's side reduced to a sum and a carry word, the own table's total kept. Commit of ``I + 2`` matched
   * - ``I + 4``
     - Open total, the sum of the two words. Position term signed by the side. ``look`` registered
   * - ``I + 5``
     - Headroom ``max_long - position - open_buy`` or ``max_short + position - open_sell``, 66 bits signed. Increase ``Qp - Ql`` of a replace and whether there is one
   * - ``I + 6``
     - Share amount ``d``, the amount to reserve and the check and write flags of each leg
   * - ``I + 3`` to ``I + 7``
     - Forwarded commits of ``I + 2`` to ``I + 6`` added into the windows
   * - ``I + 8``
     - Window and the commit of ``I + 7`` taken off the headroom and added to the own total
   * - ``C = I + 9``
     - Per leg, headroom minus ``d`` minus the commit of ``I + 8``: one carry-save level and one carry chain. ``POSITION_LONG`` before ``POSITION_SHORT``. On accept each leg ``j`` writes its total plus its amount to reserved table ``j``

The report stream registers ``pos_amt`` from ``R + 14``, reads the report port of each released table and of the position in ``R + 15``, adds the release on its side, or the signed position change with saturation, in ``R + 16``, and writes each table at the end of ``R + 17``. Each table has its own read-modify-write with the two write registers of ``mrg_expo``: the read misses the reports of ``R - 1`` and ``R - 2`` on its row, which are taken from the registers of the row being written and the row written in the cycle before, matched one cycle early.

The share read registers its request in ``T + 1`` and takes port 3 of every table in the first cycle ``X`` from ``T + 2`` in which no leg 3 reads at ``I + 2``. It reduces the four reserved less the four released totals of each side to a sum and a carry word in ``X + 1``, adds the two words in ``X + 2`` and presents ``snap_rsp`` from registers in ``X + 3``. The widths of the quantities, totals and position changes follow the fields of the type parameters, so a testbench can widen them to wrap the totals and saturate positions.

Every stage holds at most one carry chain, because a 64-bit carry chain takes about 1.2 ns at the slow corner and a register-file read adds about 0.2 ns clock-to-output and a row select. Only the side select and four carry-save levels follow a read of the tables (about 0.7 ns in ``I + 3`` and ``X + 1``). The open total and the headroom take one carry chain each in ``I + 4`` and ``I + 5`` (about 1.4 ns), and a match stage is a key compare, four masked amounts and one 34-bit carry chain from registers (about 1.5 ns). The in-loop compare in ``C`` is one carry-save level and a 66-bit sign from registers (about 1.3 ns), which leaves the rest of the cycle to the commit decision and the write enables, as in ``mrg_expo``. The report read-modify-writes add one 64-bit sum, or a 66-bit sum with saturation, after the read in ``R + 16`` (about 1.7 ns). Both streams reduce their tables with the carry-save functions ``pos_fold``, ``pos_reduce`` and ``pos_reduce_open`` of ``mrg_pkg``. These figures are estimates from the stage contents. A synthesis of the small build's unit alone, for speed and before placement, gave about 1.1 ns for its longest path between registers, and the unit has not been placed on its own.

Market data
-----------

.. list-table::
   :header-rows: 1

   * - Cycle
     - ``mrg_vol`` and ``mrg_band``
   * - ``U``
     - Operation register, class read address, state read, compare with the five older operations in flight
   * - ``U + 1`` to ``U + 3``
     - Forward prices and moments from the youngest matching older operation, tick change, square of the change, shifted terms
   * - ``U + 4``
     - Update loop: one 3:2 compression and one addition per moment, no multiply
   * - ``U + 5`` to ``U + 11``
     - State write, reciprocal, mean and mean square, square of the mean, variance
   * - ``U + 12`` to ``U + 23``
     - Square root, two nonrestoring iterations per stage
   * - ``U + 24`` to ``U + 26``
     - Class factor, clamp, band low and high
   * - ``U + 34``
     - Band write to every replica after a pad

The class table from ``mrg_cfg`` passes two registers inside ``mrg_vol``, so an operation uses the class records committed with ``W <= U - 3``. The re-band sweep count loads in ``W + 2`` and takes idle merge cycles from ``W + 3``. Re-band operations do not write the state memory.

Limit-up and limit-down plan
----------------------------

``mrg_luld`` sits beside ``mrg_vol`` and ``mrg_band`` and sees every merged operation. It keeps the last status of each instrument (state, ``P`` and ``e``, 38 bits) in a status table that only status operations write. The table is written in ``U``, the cycle in which a re-band operation reads it, so with one operation per cycle in merge order a re-band operation always reads the status of every earlier operation and no forwarding is needed. The initialization clears the table to ``UNKNOWN`` in ``instruments`` cycles, beside the other tables.

.. list-table::
   :header-rows: 1

   * - Signal
     - From, to
     - Cycle
     - Content
   * - ``luld_op``
     - ``mrg_vol`` to ``mrg_luld``
     - ``U``
     - Instrument, status flag, re-band flag and the decoded status fields of the merged operation
   * - ``luld_class``
     - ``mrg_vol`` to ``mrg_luld``
     - ``U + 1``
     - Class record of the operation's instrument, as for the band
   * - ``plan_wr``
     - ``mrg_luld`` to ``mrg_ref``
     - ``U + 34``
     - Plan entry written at the edge that ends ``U + 34``, in the band write's cycle

.. list-table::
   :header-rows: 1

   * - Cycle
     - ``mrg_luld``
   * - ``U``
     - Status table read for a re-band operation, write for a status operation
   * - ``U + 1``
     - Select the message's fields or the table's, fraction ``a + e * s`` as one carry-save sum and one addition, saturation
   * - ``U + 2``
     - Four partial products of ``P * f`` (16 by 8 bits), and ``P - m`` and ``P + m`` beside them
   * - ``U + 3``
     - One carry-save step of three terms and one 48-bit addition, ``r``
   * - ``U + 4``
     - ``P - r`` and ``P + r`` beside the compare of ``r`` with ``m``, then the select and the saturation
   * - ``U + 5`` to ``U + 34``
     - Pad, then the plan entry write to every order-lane replica

No stage holds two carry chains in series. The compare that picks ``m`` runs beside the two sums that use ``r``, and the two sums that use ``m`` were formed a cycle earlier, so the last stage is one 33-bit carry chain and a select.

The status table is a RAM of ``instruments`` words of 38 bits, built from 16 register files of 128x64 in the small build and 128 in the large build, and from flops in the reduced build. The result of ``U + 4`` is padded by 29 register stages that hold only the valid bit, the instrument index and the plan entry. The fraction sum is formed as one 4:2 carry-save step and a 19-bit addition. In ``U + 3`` the two outer products share one term, and the rounding half sits in the zero low bits of the shifted high-by-low product, so the stage is one carry-save step and one 48-bit addition.

``mrg_ref`` keeps the plan entry (state, low and high, 67 bits) in one more table per order lane. It is written from ``plan_wr`` in the band write's cycle and cleared by the same initialization sweep, so the initialization takes no longer, and it is read with the band in ``A + 1``. ``mrg_collar`` registers the plan entry and the ``PLAN_REQUIRED`` flag with the instrument record in ``A + 3``, registers the two compares of the price with the plan edges in ``A + 4`` beside the tick products with nothing in series, ranks the plan reason into ``A + 5``, and gives it to the lane reason in ``A + 6`` when no lower code fails. ``HALTED``, ``LIMIT_UP`` and ``LIMIT_DOWN`` therefore rank after ``MAX_NOTIONAL``, and the lowest code still wins. The lane part of ``mrg_leg``, the serializer and the counters take the three codes as they take every other reason.

The lane receiver of ``mrg_vol`` checks the status fields of beat 0 with the header, checks the published edges and every other price of the price beat from its captured fields in a later cycle, before the last beat, and delivers them with the message. The price compare reads no port, because the hold buffers that layout puts on the ports leave too little of the cycle for it. A status operation goes through the read-modify-write pipeline of ``mrg_vol`` to set or clear the gap flag, and leaves no result for ``mrg_band``. The state word carries the gap flag (165 bits). A trade takes ``last_valid`` from the gap before it: the scan in ``U + 1`` forwards the gap of the youngest status in flight, and when no status in flight precedes the youngest trade, that trade's ``last_valid`` is taken in ``U + 2`` as the inverse of the stored gap. The variance stage ``mrg_vol_var`` takes only the state fields that it reads and returns its result as separate fields, and ``mrg_vol`` carries the class record beside it in seven registers, so the class fields never pass through the variance stage.

``mrg_cfg`` stages ``PLAN_REQUIRED`` (``INS_FLAGS`` bit 2) with the instrument record and the three ``CLS_AUC_`` registers with the class record, so they reach ``class_tab`` with the rest of the class. Counters 14 and 15 count the status strobes of ``mrg_vol``, and ``REJECT_c`` runs to ``c = 28``. ``mrg_luld`` clears its status table in ``instruments`` cycles beside the other tables, and its ``init_done_o`` joins the block's initialization, so the initialization bound is unchanged. The class record is 128 bits wide with the auction fields, which puts 2,048 flops in the class table of ``mrg_cfg_stage`` and 4,096 in the two copies inside ``mrg_vol``.

The top level asserts that every status is counted in its merge cycle, that every trade, quote and re-band operation writes its band and every status its plan entry in ``U + 34`` for its own instrument, and that a plan write and a band write in one cycle name the same instrument.

Self-trade prevention
---------------------

Self-trade prevention adds one shared unit, ``mrg_stp``, beside ``mrg_expo`` and ``mrg_pos`` on the order stream. It holds the level table of every instrument and the self-trade groups of every account, adds its compares to the one commit loop and chooses the slot of every reference that a commit makes. Every other change is a field carried along an existing pipeline: the instrument, side and price of each leg from the lane part of ``mrg_leg``, the reference of each term in the open-order entry and of each leg in the leg record, and the references that a report removes, which ``mrg_oid`` forms beside its report result.

Interfaces
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - From, to
     - Cycle
     - Content
   * - ``stp_lane``
     - ``mrg_leg`` lane part to ``mrg_dec``
     - ``A + 4``, registered, with ``pos_lane``
     - ``stp_lane_t`` of the unit completed in ``A``: instrument, side and price of each valid leg (the legs that ``pos_lane`` marks valid), and ``crossed`` for a group two of whose legs on one instrument and opposite sides cross
   * - ``iss_stp``
     - ``mrg_dec`` to ``mrg_stp``, ``mrg_leg``
     - ``I + 2``, with ``iss_pos``
     - ``stp_lane_t`` of the issued unit. No leg is valid for a cancel or a unit issued with kind none.
   * - ``acct_wr``
     - ``mrg_cfg`` to ``mrg_stp``
     - ``W + 1``
     - ``acct_wr_t`` with ``stp``, the account's group and previous group, reduced by ``mrg_stp`` to ``log2(G)`` bits
   * - ``stp_reason``
     - ``mrg_stp`` to ``mrg_dec``
     - ``C``, combinational
     - ``SELF_TRADE``, ``STP_LEVELS`` or zero
   * - ``stp_commit``
     - ``mrg_stp`` to ``mrg_oid``, ``mrg_leg``
     - ``C``, combinational, independent of the accept of ``C``
     - ``stp_commit_t``: for each leg, whether the commit makes a reference and the bank and slot that it joins or claims if accepted. Leg 0 is the new order's live term or the replace's pending term. ``held`` is clear for every leg of a unit whose account has ``g = 0``, for legs that are not valid, and for cancels.
   * - ``stp_rel``
     - ``mrg_oid`` to ``mrg_stp``
     - ``R + 10``, with ``rpt_res``
     - ``stp_amt_t``: per bank, the instrument row and the references removed from each of its two slots, valid only where an amount is nonzero
   * - ``stp_snap_req``
     - ``mrg_cfg`` to ``mrg_stp``
     - ``T + 1``
     - ``stp_snap_req_t``: strobe and instrument of an ``STP_READ`` accepted in ``T``
   * - ``stp_snap_rsp``
     - ``mrg_stp`` to ``mrg_cfg``
     - ``X + 3``
     - ``stp_snap_rsp_t`` of the table read in ``X``, loaded into the snapshot registers at the end of that cycle, which is the write's ``W``

``mrg_oid`` records in each entry whether its live term and its pending term hold a reference, with the bank and slot of each (four bits a term). A new order takes ``stp_commit.legs[0]`` as its live reference and a replace as its pending reference, and a replaced report moves the pending reference to the live one. The shared part of ``mrg_leg`` records the instrument of each leg from ``iss_stp`` and its slot and flag from ``stp_commit`` in the order half of the leg record, and its bank is the leg's index. At a report, ``mrg_oid`` compares the references held before the report with those held after it. For a single order both terms lie in one instrument row, so the removal of each slot is the number of terms that held it before less the number after, 0 to 2. For a group, leg ``j`` removes one reference from its slot in bank ``j`` when it held one and is done or closed after the report.

Self-trade terms in the lane part
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The lane part forms the self-trade terms of a unit beside its share terms and in the same cycles. The instrument and price of each arrival are taken from ``msg`` in ``A + 1`` and carried with its side to ``A + 3`` in the share tag. A held leg writes its level (instrument, side and price) into the same slot as its share terms, so each lane holds one set of three level slots, written in ``A + 3`` with the share terms. The argument for the share terms holds unchanged: the group reads its slots in ``A + 3`` of its last leg, and the next leg 0 arrives no earlier than ``A + 8``.

In ``A + 3`` a unit takes the held slots below its last leg and the level of the arriving leg. For every one of the six pairs of legs, an equality compare of the instruments and of the sides runs beside two 32-bit magnitude compares of the prices, one in each direction. The side of the lower leg selects the compare that puts the buy price at or above the sell price, and the crossing flag ``crossed`` is the OR of the six pair results over the legs that ``pos_lane`` marks valid. ``stp_lane`` is registered into ``A + 4`` with ``pos_lane`` and is valid with ``pos_lane_valid``. Every input of the stage leaves a register, so the path is the slot select, one 32-bit compare, the side select and a six-input OR. Legs that are not valid are zero.

The lane part asserts that the valid legs of ``stp_lane`` equal those of ``pos_lane``, that each valid leg has the side of its share leg, that legs that are not valid are zero and that ``crossed`` is never set with fewer than two valid legs.

Levels in the leg record
~~~~~~~~~~~~~~~~~~~~~~~~

The shared part carries the instrument of each valid leg from ``iss_stp`` in ``I + 2`` to the commit, in registers of ``log2(instruments)`` bits, as it carries the securities. At the group's commit it writes ``leg_order_t.stp[j]`` for every leg ``j`` below the count ``n``: ``held`` and ``slot`` from ``stp_commit.legs[j]`` and the leg's instrument. Every leg from ``n`` to 3 is written as zero, whatever ``stp_commit`` and ``iss_stp`` carry for it. The bank of a leg's level is its index ``j``, so it is not stored.

``leg_order_t`` grows by 72 bits to 528. The RAM word holds per leg ``log2(instruments)`` bits of instrument, the slot bit and the held bit, and grows as the table shows. In each build the word crosses a macro column boundary, so the order half takes one more column of macros.

.. list-table::
   :header-rows: 1

   * - Build
     - Instrument bits
     - Order word (bits)
     - Macros of the order half
     - Pipeline flops
   * - Small (1,024 records)
     - 11
     - 428 to 480
     - 56 to 64 register files of 128x64
     - 308
   * - Large (8,192 records)
     - 14
     - 440 to 504
     - 448 to 512 register files of 128x64
     - 392
   * - Reduced (16 records)
     - 6
     - 408 to 440
     - 9 to 10 register files of 32x46
     - 168

The pipeline flops are the instrument registers from ``I + 3`` to ``C``. The lane part adds 444 flops per lane: 96 for the instrument and price in the share tag, 147 for the three level slots and 201 for the ``stp_lane`` register.

The field travels with the rest of the order half. It is written into the RAM with the order half, forwarded by ID into the report tracking stages from ``order_seen`` for groups accepted in ``R + 3`` to ``R + 7``, and given to ``mrg_oid`` in ``leg_order`` (for a group accepted in ``R + 8``) and in ``leg_rpt_rsp`` in ``R + 8``. ``mrg_oid`` therefore sees the level of every leg at a report, with the instrument zero-extended to 16 bits.

Note that ``stp_commit`` is combinational in ``C``, so the ``stp`` part of ``leg_order`` settles late in the commit cycle, after the slot choice of ``mrg_stp``, while the rest of the order half leaves registers. Every consumer of it registers it in ``C``: the RAM write, the ``order_seen`` register and the forwarding into the report evaluated in ``R + 8`` inside ``mrg_oid_commit``. The accept is not in this path, because ``stp_commit`` does not depend on it.

The shared part asserts that ``iss_stp_valid`` equals ``iss_pos_valid`` and that the valid legs of both agree, that a group commit holds no level at or past its count and holds each level in the bank of its own leg, and that every leg of an accepted group is on an instrument of the build, so the cut to ``log2(instruments)`` bits loses nothing.

Level table (mrg_stp)
~~~~~~~~~~~~~~~~~~~~~

``mrg_stp`` holds the self-trade groups of every account and the eight level slots of every instrument. Every table has one writer and is held in the RAM wrapper, and the initialization sweep clears all of them in ``instruments`` cycles (2,048 in the small build, 16,384 in the large). The account table is cleared in the first ``accounts`` cycles of the same sweep.

.. list-table::
   :header-rows: 1

   * - Table
     - Writer
     - Read ports
   * - Groups ``g`` and ``g'`` of each account, ``log2(G)`` bits each
     - ``acct_wr``, one cycle after it arrives
     - One, read at issue
   * - Order half of slot ``s`` of bank ``b``: group, side, 32-bit price and added count
     - The order commit, one slot per bank
     - Four, port ``k`` read at the instrument of leg ``k`` (``mrg_stp_ord``)
   * - Report half of bank ``b``: the removed counts of its two slots
     - The report stream
     - Four order ports and the report port (``mrg_stp_rpt``)

Counts are ``W = clog2(oid_sets * 16) + 2`` bits wide (16 small, 19 large, 12 reduced) and run modulo ``2^W``, which is wider than twice the open-order slots, so the live count ``added - removed`` never wraps. A slot word is 53 bits in the small build and 58 in the large, and a report row 32 and 38 bits. The order half of a bank is held as one RAM per slot, because a commit writes one slot of a bank and the register files have no write mask. A single RAM per bank would need the other slot's youngest word at the commit. That gives 8 order RAMs, 4 report RAMs and the account table. On register files every read port has its own copy of the array, so the copies come to about 30 Mbit of order halves and 12 Mbit of report halves in the large build, and 4.8 Mbit in all in the small. In the reduced build every table is held in flops, once.

The order stream reads the groups of ``iss.account`` at ``I``, and the account write is placed in ``W + 2``, so a unit with ``I >= W + 3`` sees a commit of ``W`` and one with ``I = W + 2`` does not. In ``I + 2`` each present leg reads port ``k`` of all eight order slots and all four report rows at its instrument. A slot is live when its added count differs from its removed count, which is an equality and not a subtraction. From the row read, each unit forms a view: for every leg and every slot, whether the slot blocks the leg (live, of group ``g`` or ``g'`` when that group is nonzero, on the other side, and reached by the leg's price), and for the rows that the unit can write (leg 0 in every bank and leg ``j`` in bank ``j``) whether each slot is live, whether it holds the leg's own tag, and its added count.

Every commit between the read and the check is forwarded into the view, per bank and matched by instrument. A commit writes at most one slot per bank, and the written slot is live for every younger unit, because the new reference cannot be removed by a report that the younger unit sees. Forwarding therefore sets the written slot live, takes its added count, and compares the committed leg's tag with the younger leg, all between registers and beside the late accept, which only selects the register input. The commit of ``I + 2`` is missed by the read and is kept in registers with its accept for ``I + 3``.

In ``I + 8`` the unit decides twice, once with the view as it stands and once with the commit of that cycle forwarded, and registers both decisions: the reason, each leg's reference (held, bank and slot) and each leg's added count plus one. In ``C`` the accept of ``C - 1`` selects one of them, so ``reason_o`` and ``commit_o`` are a multiplexer from registers and the commit loop gains only that select. On accept, each written bank receives the leg's tag and the added count plus one. A claimed slot is free, so its added count equals its removed count and the same increment sets it to ``removed + 1``.

.. list-table::
   :header-rows: 1

   * - Cycle
     - ``mrg_stp`` order stream
   * - ``I``
     - Kind and group flag. Account groups read at ``iss.account``
   * - ``I + 1``
     - Groups registered
   * - ``I + 2``
     - ``iss_stp``: each present leg reads port ``k`` of every order slot and report row at its instrument
   * - ``I + 3``
     - Live flags (count equality), blocking flags (32-bit price compare) and own-tag flags of the view. Commit of ``I + 2`` taken from registers, commit of ``I + 3`` forwarded on accept
   * - ``I + 4`` to ``I + 7``
     - Commit of the cycle forwarded on accept
   * - ``I + 8``
     - Both outcomes of the commit of ``I + 8``: crossing flags, ``SELF_TRADE`` before ``STP_LEVELS``, join or claim per leg and the added count plus one, registered
   * - ``C = I + 9``
     - Decision selected by the accept of ``I + 8``. ``reason_o`` and ``commit_o`` from registers. On accept, each bank written at most once

A single order joins the lowest ``k`` with its tag and a nonzero live count, or claims the lowest free slot of the bank with the most free slots, the highest bank on ties. Leg ``j`` of a group joins or claims in bank ``j`` only. With ``g = 0`` no leg holds a reference and no ``STP_LEVELS`` is raised, but the levels of ``g'`` still block. ``crossed`` from the lane part fails ``SELF_TRADE`` only when ``g`` or ``g'`` is nonzero.

The report stream takes ``stp_rel`` in ``R + 10`` and delays it to ``R + 15``, reads the report port of each bank with a valid amount in ``R + 15``, adds the removal of 0 to 2 to each slot in ``R + 16`` and writes the bank's row at the end of ``R + 17``, so the removal is seen by orders with ``I >= R + 16`` and not by ``I = R + 15``. Each bank has the read-modify-write of ``mrg_pos_rpt``: the read misses the reports of ``R - 1`` and ``R - 2`` on its row, which are taken by amount from the row being written and the row written in the cycle before, matched one cycle early.

The staged read registers its request in ``T + 1`` and takes port 3 of every order slot and report row in the first cycle ``X`` from ``T + 2`` in which no leg 3 reads at ``I + 2``. It subtracts the removed from the added counts in ``X + 1``, clears free slots and an instrument at or above the count in ``X + 2`` and presents ``stp_snap_rsp`` from registers in ``X + 3``, which is ``W``. It therefore counts commits with ``C <= W - 4`` and reports with ``R <= W - 21``.

Every stage holds at most one carry chain. After a read of the tables only the 32-bit price compare and the count equalities follow (about 1.0 ns after the read in ``I + 3``), beside two forwarding multiplexers. A forwarding stage is an instrument compare and a price compare between registers, about 1.2 ns. ``C`` holds a multiplexer, the bank write enables and the forwarding into younger units, which are compare results selected by the slot of the commit. The staged read has one ``W``-bit subtraction after its read in ``X + 1``. The longest path is the loop into ``I + 8``: the decision selected in ``C``, the bank and slot it writes, the forwarding into the unit behind it, that unit's slot choice and a ``W``-bit increment. A synthesis of the unit alone at the reduced size (64 instruments, whose tables are flops), for area and before placement, met the clock with 110 ps to spare by its estimate of the layout, on exactly that path, and estimated about 1.3 ns to spare for a build for speed. The unit has not been placed on its own.

The unit asserts that a removal never exceeds the live count of its slot, that a commit writes each bank at most once and holds references only for valid legs of an account in a group, that no two live levels of one group cross on a row that a committed unit read, that the view checked in ``C`` equals the view formed from the youngest table, that the staged read keeps its bound, and that nothing arrives before ``init_done``. Cover properties count both reasons, a crossing group, a join, a claim, a slot freed by a report and by a removal of two, a full bank, a full row and a full bank beside a leg that found room.

References in the open-order table
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each entry of ``mrg_oid`` records the level reference of its live term and of its pending term as an ``stp_ref_t`` (flag, bank and slot, four bits). The instrument row is not stored again, because both terms of a single order lie in the row of the instrument that the entry already holds. The two references follow the terms that they belong to, so each sits in the half that writes those terms:

.. list-table::
   :header-rows: 1

   * - Field
     - Half
     - Written by
     - Content
   * - ``oid_order_t.stp``
     - order, fixed part
     - an accepted new order
     - Live reference as the order opened, ``stp_commit.legs[0]``
   * - ``oid_request_t.pend_stp``
     - order, request part
     - an accepted replace, kept by every other order write
     - Pending reference, ``stp_commit.legs[0]`` of the replace
   * - ``oid_report_t.live_stp``
     - report
     - every applied report
     - Live reference once a report has claimed the report half

The live reference is read as the live terms are: from the report half when its generation is the occupant's, and otherwise from the fixed part (``oid_live_stp``). The pending reference counts only while the entry has a replace pending. A group entry records none in any half, because the references of its legs are in the order half of the leg record (``leg_order_t.stp``, with the bank of leg ``j`` equal to ``j``).

Commit
^^^^^^

``stp_commit`` arrives in ``C`` from ``mrg_stp`` and is independent of the accept of ``C``. ``mrg_oid_commit`` adds it to the order write of ``C`` in the same place where a group takes the head of the free list: a new single order takes ``legs[0]`` into ``order.stp`` and a replace takes it into ``request.pend_stp``. A register set in ``C - 1`` marks a replace, so a cancel keeps the pending reference of a replace that is still pending. The accept of ``C`` still reaches only the write enables, so the loop is unchanged in depth. The write of ``C`` is forwarded to the order and report evaluations of ``C`` and, through the write history of the last two cycles and the view registers, to every lookup in flight, so the references reach every check with the rest of their half. A cancel must present ``held`` clear in ``legs[0]``, which an assertion checks.

Report removal
^^^^^^^^^^^^^^

The report evaluation in ``R + 8`` gives, for each outcome of that cycle's order commit, the report-half write and the removal. The write carries ``live_stp``: the pending reference for a replaced report, and the live one for every other report (``oid_report_live_stp``). The removal (``oid_stp_removal``) compares the references held before the report with those held after it:

* For a single order, the live term holds its reference while the entry is open, and the pending term while a replace is pending. The state after the report is the entry as the report-half write leaves it, with nothing held when the report closes the order. For each of the eight slots of the row the amount is the number of terms that held it before less the number after, from 0 to 2, and every valid bank names the entry's instrument.
* For a group, leg ``j`` holds its reference while the entry is open, ``leg_order.stp[j].held`` is set, ``j`` is below the count and the leg is not done. A leg that held one before the report and not after it removes 1 from its slot in bank ``j`` of ``stp[j].instrument``. The record is the one that the group evaluation reads (``leg_rpt_rsp`` with the report-half write of ``R + 8``, or the record of a group accepted in ``R + 8``).

A bank is valid only where an amount is nonzero, and an invalid bank is all zero. A report that is not applied (unknown, unexpected or without a valid stage) removes nothing. ``R + 9`` selects the removal by the accept of ``R + 8`` as it selects the report result, and ``stp_rel`` is registered into ``R + 10`` beside ``rpt_res``. ``stp_rel_valid_o`` is set in ``R + 10`` when some bank is valid.

.. list-table::
   :header-rows: 1

   * - Report on a single order
     - Removes
   * - Partial fill, acknowledged, cancel reject
     - nothing
   * - Replaced
     - the old live reference, also when the pending term holds the same slot
   * - Replace reject
     - the pending reference
   * - Full fill, cancelled, reject of the new order
     - both references, 2 from one slot after a replace at an unchanged price

Widths
^^^^^^

Each reference adds 4 bits to one stored word, 12 bits per slot in all. ``stp_amt_t`` is 84 bits (per bank a valid flag, a 16-bit instrument and two 2-bit amounts). Every half has a read port per stream, and on register files each port has its own copy, for each of the 16 slots of a set, so the arrays grow by ``12 x 2 x 16`` bits per set. No word crosses a macro column, so every array keeps its macros.

.. list-table::
   :header-rows: 1

   * - Build
     - Sets
     - Fixed part (bits)
     - Request part (bits)
     - Report half (bits)
     - Added array bits
   * - Small
     - 1,024
     - 179 to 183
     - 91 to 95
     - 118 to 122
     - 393,216
   * - Large
     - 8,192
     - 186 to 190
     - 94 to 98
     - 118 to 122
     - 3,145,728
   * - Reduced
     - 64
     - 172 to 176
     - 86 to 90
     - 118 to 122
     - 24,576

In the large build the fixed part reaches 190 of the 192 bits of its three columns of 64-bit macros, so the reference of the live term fits there only because the security was placed in the request part. The flops grow by about 450 bits: 12 bits in each view register of both lookup pipelines, the references in the two prepared results and the write history, and the two prepared removals with the registered one.

Assertions
^^^^^^^^^^

``mrg_oid_commit`` asserts that references are removed only by an applied report, that a bank is valid exactly when one of its amounts is nonzero, that a single order removes at most two references, that a group removes at most one per bank, and that a cancel holds no reference. ``mrg_oid`` asserts that ``stp_rel_valid_o`` is set only beside ``rpt_res_valid_o``.

Decision unit and top level
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``mrg_dec`` holds ``stp_lane`` of each lane beside ``pos_lane``. Both are taken with ``pos_valid`` in ``A + 4`` into one register per lane and leave as ``iss_stp`` and ``iss_pos`` in ``I + 2`` of the issued unit, straight through when they arrive in that cycle. The share terms already carry the rule that a lane's next unit brings its own terms no earlier than ``A + 8`` while ``I + 2`` is at most ``A + 7``, so the self-trade terms need no flag of their own, and the held and overwrite assertions of the share terms cover them. ``iss_stp`` is zero for a cancel and for a unit issued with kind none, as ``iss_pos`` is.

``commit_accept`` also requires ``stp_reason`` to be zero, which adds one input to the AND of the unit reasons and nothing in series on the loop. The reject reason takes ``stp_reason`` as the lowest nonzero code among the seven reasons of the commit, as a balanced tree of three levels, and drops it when the open-order reason is ``GROUP_REPLACE``, as it drops the exposure and share reasons. ``SELF_TRADE`` and ``STP_LEVELS`` are the two highest codes, so they appear only when no other check fails.

``mrg_top`` places ``mrg_stp`` beside ``mrg_expo`` and ``mrg_pos`` and connects it as follows.

.. list-table::
   :header-rows: 1

   * - Net
     - From
     - To
     - Cycle
   * - ``stp_lane``
     - ``stp_o`` of every lane part
     - ``stp_i`` of ``mrg_dec``
     - ``A + 4``, with ``pos_lane_valid``
   * - ``iss_stp``
     - ``iss_stp_o`` of ``mrg_dec``
     - ``stp_i`` of ``mrg_stp``, ``iss_stp_i`` of ``mrg_leg``
     - ``I + 2``, with ``iss_pos_valid``
   * - ``stp_reason``
     - ``reason_o`` of ``mrg_stp``
     - ``stp_reason_i`` of ``mrg_dec``
     - ``C``
   * - ``stp_commit``
     - ``commit_o`` of ``mrg_stp``
     - ``stp_commit_i`` of ``mrg_oid`` and ``mrg_leg``
     - ``C``
   * - ``stp_rel``
     - ``stp_rel_o`` of ``mrg_oid``
     - ``rel_i`` of ``mrg_stp``
     - ``R + 10``
   * - ``stp_snap_req``
     - ``stp_snap_o`` of ``mrg_cfg``
     - ``snap_i`` of ``mrg_stp``
     - ``T + 1``
   * - ``stp_snap_rsp``
     - ``snap_o`` of ``mrg_stp``
     - ``stp_snap_i`` of ``mrg_cfg``
     - ``W``
   * - ``acct_wr``
     - ``acct_wr_o`` of ``mrg_cfg``
     - ``mrg_stp``, ``mrg_expo``, ``mrg_thr``
     - ``W + 1``

``iss_pos_valid`` is the valid of ``iss_stp`` at ``mrg_stp`` and ``mrg_leg``. The ``init_done_o`` of ``mrg_stp`` joins the block's initialization, so the block leaves it only when the level table and the account groups are clear.

The top level asserts the following about the self-trade nets:

* The lane parts mark the same legs valid in ``stp_lane`` as in ``pos_lane``.
* ``stp_reason`` is ``SELF_TRADE``, ``STP_LEVELS`` or zero, and nonzero only in a commit cycle.
* A commit makes a reference only for a leg that was valid in the unit's ``iss_stp`` seven cycles earlier, and leg ``j`` of a group only in bank ``j``.
* ``stp_rel`` is valid only beside an applied report result, names at least one bank, and every bank that it names removes a nonzero amount.

Registers
~~~~~~~~~

``mrg_cfg_stage`` stages ``ACC_STP`` with the account record. Both fields are kept at their full six bits, read back as written, and carried unreduced in ``acct_wr.stp`` at ``ACC_COMMIT``, and ``mrg_stp`` keeps the low ``log2(G)`` bits. ``STP_INDEX`` is one more staging register. ``STP_READ`` is a commit kind of its own, so it waits for the end of the initialization as the other commits do. A level read accepted in ``T`` presents ``stp_snap_req`` in ``T + 1``, or in the cycle after the initialization ends when it was written during it, and it holds ``awready``, ``wready`` and ``bvalid`` low until ``stp_snap_rsp`` arrives. The 16 snapshot registers are loaded at the end of that cycle and ``bvalid`` rises in the next. An index at or above the build's instrument count requests instrument 0 and loads zero into every slot, so the timing is the same.

The share read and the level read share the write response logic, because only one write is outstanding at a time. A flag registered with the read selects which response ends it and which snapshot is loaded, so a level read leaves the share snapshot unchanged and a share read leaves the level snapshot unchanged. The age counter and its assertion of the share read bound both reads to between five and ``SnapBound`` cycles after the cycle before the request. ``mrg_cfg`` also asserts that a slot with a live count of zero arrives with zero in every field.

The snapshot registers are decoded as a word-aligned range from ``0x0610`` to ``0x064C``. Address bits 5 to 3, less two, select the slot and bit 2 selects the word, so the read mux adds one 3-bit subtraction and an 8-to-1 select beside the counter read. ``STP_LEVEL_k`` returns the live count in bits 18 to 0, the group in bits 29 to 24 and the side in bit 31. The other addresses between ``0x0600`` and ``0x064F`` are unmapped. ``REJECT_c`` runs to ``c = 30`` (counters 61 and 62), and ``VERSION`` reads ``0x00010400``.

.. list-table::
   :header-rows: 1

   * - Port
     - Unit
     - Cycle
     - Content
   * - ``stp_snap_valid_o``, ``stp_snap_o``
     - ``mrg_cfg``, ``mrg_cfg_stage``
     - ``T + 1``
     - ``stp_snap_req_t``
   * - ``stp_snap_valid_i``, ``stp_snap_i``
     - ``mrg_cfg``
     - ``W``
     - ``stp_snap_rsp_t``
   * - ``stp_i``
     - ``mrg_dec``
     - ``A + 4``, with ``pos_valid_i``
     - ``stp_lane_t`` of each lane
   * - ``iss_stp_o``
     - ``mrg_dec``
     - ``I + 2``, with ``iss_pos_valid_o``
     - ``stp_lane_t`` of the issued unit
   * - ``stp_reason_i``
     - ``mrg_dec``
     - ``C``
     - Reason of ``mrg_stp``

``tb_mrg_cfg`` checks ``ACC_STP`` and ``STP_INDEX`` with their listed bits, the groups in the account commit, the access errors of the new addresses, level reads at every response delay from five to ten cycles, past the count, mixed with share reads and during the initialization, the snapshots after a reset, and counters 61 and 62. The self-trade path through ``mrg_stp`` and the top level is not covered by this bench.

The formal harnesses and the mutant proof wrappers that instantiate ``mrg_dec``, ``mrg_cfg_stage``, ``mrg_oid`` and ``mrg_leg`` tie the new inputs to zero (``iss_stp_valid_i`` follows ``iss_pos_valid_i`` where the harness drives share terms) and leave the new outputs open, so they prove what they proved before.
