Merenguix-PTR interface specification
=====================================

Merenguix-PTR is a pre-trade risk gate that sits between a strategy engine and an order-entry TCP engine. Every order, cancel, replace and multi-leg order from the strategy engine is checked against a volatility-scaled price collar, fat-finger limits, per-account exposure, share limits per security, self-trade groups of accounts, duplicate client order IDs and rate throttles. It is then released unchanged to the TCP engine or answered with a reject message. Execution reports from the TCP engine release or convert the exposure that orders reserved, and trade and quote updates from the feed handler drive the collar.

This document states what you see at the ports and registers. It is written so that a reference model and a testbench can be built from it alone. Where a rule gives a cycle, it is exact, not a bound.

Builds
------

The builds come from one configuration record in ``mrg_pkg`` (``CFG_SMALL``, ``CFG_LARGE`` and ``CFG_PNR``). The build tops are ``mrg_small``, ``mrg_large`` and ``mrg_pnr``. The reduced build is used for the layout.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Small build
     - Large build
     - Reduced build
   * - Order lanes (``ord_in``, ``ord_out``, ``rej_out``)
     - 1
     - 4
     - 1
   * - Execution-report lanes (``rpt_in``)
     - 1
     - 4
     - 1
   * - Market-data lanes (``md_in``)
     - 1
     - 2
     - 1
   * - Instruments
     - 2,048
     - 16,384
     - 64
   * - Accounts
     - 64
     - 1,024
     - 16
   * - Open orders committed
     - 8,192
     - 65,536
     - 512
   * - Open-order table sets per bank
     - 1,024
     - 8,192
     - 64
   * - Sessions
     - 16
     - 64
     - 4
   * - Instrument classes
     - 16
     - 16
     - 16
   * - Leg records (open multi-leg orders)
     - 1,024
     - 8,192
     - 16
   * - Securities
     - 512
     - 4,096
     - 16
   * - Self-trade groups
     - 16
     - 64
     - 4

Ports
-----

There is one clock and one reset. All ports are synchronous to ``clk``. Lane ports are packed arrays with one element per lane (``L`` order lanes, ``P`` report lanes, ``M`` market-data lanes).

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Core clock, 390.625 MHz
   * - ``rst_n``
     - in
     - 1
     - Asynchronous active-low reset
   * - ``ord_in_tvalid``, ``ord_in_tready``, ``ord_in_tlast``
     - in, out, in
     - ``L``
     - Orders, cancels and replaces, AXI4-Stream slave
   * - ``ord_in_tdata``, ``ord_in_tkeep``
     - in
     - ``L`` x 64, ``L`` x 8
     -
   * - ``ord_out_tvalid``, ``ord_out_tready``, ``ord_out_tlast``
     - out, in, out
     - ``L``
     - Accepted messages to the TCP engine, AXI4-Stream master
   * - ``ord_out_tdata``, ``ord_out_tkeep``
     - out
     - ``L`` x 64, ``L`` x 8
     -
   * - ``rej_out_tvalid``, ``rej_out_tready``, ``rej_out_tlast``
     - out, in, out
     - ``L``
     - Reject messages to the strategy engine, AXI4-Stream master
   * - ``rej_out_tdata``, ``rej_out_tkeep``
     - out
     - ``L`` x 64, ``L`` x 8
     -
   * - ``rpt_in_tvalid``, ``rpt_in_tready``, ``rpt_in_tlast``
     - in, out, in
     - ``P``
     - Execution reports, AXI4-Stream slave
   * - ``rpt_in_tdata``, ``rpt_in_tkeep``
     - in
     - ``P`` x 64, ``P`` x 8
     -
   * - ``md_in_tvalid``, ``md_in_tready``, ``md_in_tlast``
     - in, out, in
     - ``M``
     - Trade, quote and status updates, AXI4-Stream slave
   * - ``md_in_tdata``, ``md_in_tkeep``
     - in
     - ``M`` x 64, ``M`` x 8
     -
   * - ``s_axil_*``
     - in, out
     - address 16, data 32
     - AXI4-Lite slave (``awaddr``, ``awprot``, ``awvalid``, ``awready``, ``wdata``, ``wstrb``, ``wvalid``, ``wready``, ``bresp``, ``bvalid``, ``bready``, ``araddr``, ``arprot``, ``arvalid``, ``arready``, ``rdata``, ``rresp``, ``rvalid``, ``rready``)
   * - ``time_ns``
     - in
     - 64
     - Nanosecond time for the throttles, must not decrease and must stay below 2^64 - 2^35
   * - ``kill_i``
     - in
     - 1
     - Hardware kill request, ORed with ``CTRL.KILL``

Cycle numbering
~~~~~~~~~~~~~~~

A cycle is the clock period that ends at a rising edge. A transfer happens in cycle ``n`` when ``tvalid`` and ``tready`` are both high at the edge that ends cycle ``n``. The arrival cycle ``A`` of a message is the cycle of its ``tlast`` transfer, or for a ``tlast`` that the lane holds (see Streams) the cycle in which the hold ends. The expiry of a leg timeout (see Multi-leg orders) is also an arrival on its lane. Inputs such as ``time_ns`` and ``kill_i`` are "sampled in cycle ``n``" when their value at the edge that ends cycle ``n`` is used.

Streams
~~~~~~~

Every stream carries 32-byte messages as four 64-bit beats. Byte 0 of a beat is ``tdata[7:0]``. Multi-byte fields are little-endian. ``tkeep`` must be all ones on every beat, and ``tlast`` is set on the fourth beat. The gate sends every output message as four beats with ``tkeep`` all ones and ``tlast`` on the fourth. Once ``tvalid`` is asserted on an output it stays asserted, with ``tdata``, ``tkeep`` and ``tlast`` stable, until the transfer. The beats of one output message are sent in consecutive cycles whenever ``tready`` is high.

``ord_in_tready`` is low while the block is in reset or initializing (see Reset). Afterwards it is lowered in two cases only:

* While the lane's hold runs, before a fourth beat or after a runt's ``tlast``. The hold runs after the lane's previous arrival ``Ap`` until cycle ``Ap + 4k``. Here ``k`` is 1 when the arrival in ``Ap`` was a leg that left its group open, and otherwise ``k`` is the number of outcomes of the unit that ``Ap`` completed (see Multi-leg orders). ``ord_in_tready`` is low in a cycle ``c < Ap + 4k`` in which three beats of the current message have been transferred and the fourth has not. A four-beat message's ``tlast`` is therefore transferred in ``Ap + 4k`` at the earliest, and that transfer is its arrival. A message longer than four beats waits at its fourth beat in the same way. For single messages ``k = 1``, and a four-beat message never meets the rule. After a group of ``n`` legs, or a unit of ``k`` rejected legs and messages, the next message's fourth beat waits until ``Ap + 4n`` or ``Ap + 4k``. A message shorter than four beats (a runt, which the framing rules forbid) cannot be known before its ``tlast``. When a runt's ``tlast`` is transferred before ``Ap + 4k``, the lane holds the beat until ``Ap + 4k``, which becomes its arrival cycle, and ``ord_in_tready`` is low from the cycle after the transfer up to and including that arrival cycle. The same holds for the ``tlast`` of a message longer than four beats that was part way in when a leg timeout expired. No other ``tlast`` is held.
* Before the first beat of a message, while an egress buffer of the lane is short of space. The ``ord_out`` and ``rej_out`` buffers of a lane hold eight messages each, not counting the message being sent. A message leaves its buffer at the end of the cycle before its first beat is presented, so its entry is free in the cycle in which that beat is first presented, however long ``tready`` then holds the beat. Outcome ``i`` of a unit with arrival ``A`` (``i`` from 0, see Pass latency) is written into its buffer at the end of cycle ``A + 18 + 4i``. Each message counts as in flight on its lane from the end of cycle ``Am + 1``, where ``Am`` is its own arrival, to the end of the cycle in which its outcome is written, so a leg held for its group counts from its own arrival. At a message boundary, ``ord_in_tready`` is low in cycle ``c`` when, during cycle ``c - 1``, either buffer had fewer free entries than the lane's messages in flight plus three. At most five messages of a lane are in flight at once, so with ``ord_out_tready`` and ``rej_out_tready`` held high this never happens.

``rpt_in_tready`` and ``md_in_tready`` are high whenever the block is out of reset and initialized. Report and market-data lanes never apply backpressure. All three rise together, in the cycle after the initialization ends.

Port timing
~~~~~~~~~~~

Every output is driven from a register of the block, and no input port reaches an output port through logic alone. Each ready is computed in the cycle before it is presented, from the state of the block and the inputs of that cycle, so you can give the full port budget to your own logic on both sides.

.. list-table::
   :header-rows: 1

   * - Port
     - Outputs
     - Driven from
     - Ready or valid depends on
   * - ``clk``, ``rst_n``
     - none
     -
     - ``rst_n`` reaches only the reset synchronizer
   * - ``ord_in``
     - ``tready``
     - register
     - initialization, a ``tlast`` held by the lane, the hold before a fourth beat and, before a first beat, the egress credit, each as it stood in the previous cycle
   * - ``ord_out``, ``rej_out``
     - ``tvalid``, ``tdata``, ``tkeep``, ``tlast``
     - registers (``tkeep`` is constant, ``tlast`` is decoded from the beat counter)
     - ``tvalid`` on the lane's egress buffer alone. ``tready`` only advances the beat.
   * - ``rpt_in``, ``md_in``
     - ``tready``
     - register
     - initialization, as it stood in the previous cycle
   * - ``s_axil`` write address and data
     - ``awready``, ``wready``
     - registers
     - an address or data already taken, a write response not yet taken and a commit that waits, each as it stood in the previous cycle
   * - ``s_axil`` write response
     - ``bvalid``, ``bresp``
     - registers
     - the write, or the end of the initialization for a commit that waits
   * - ``s_axil`` read address and data
     - ``arready``, ``rvalid``, ``rdata``, ``rresp``
     - registers
     - ``arready`` on a read response not yet taken, as it stood in the previous cycle
   * - ``time_ns``, ``kill_i``
     - none
     -
     - sampled in the arrival cycle of an order, and ``kill_i`` also for ``STATUS``

Message formats
---------------

Order input
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Beat
     - Bits
     - Field
   * - 0
     - 7:0
     - Type: ``0x01`` new order, ``0x02`` cancel, ``0x03`` replace, ``0x04`` leg of a multi-leg order
   * - 0
     - 8
     - Side: 0 buy, 1 sell
   * - 0
     - 10:9
     - Leg index, from 0 (legs only, ignored otherwise)
   * - 0
     - 13:11
     - Leg count ``n``, 2 to 4 (legs only, ignored otherwise)
   * - 0
     - 15:14
     - Ignored
   * - 0
     - 23:16
     - Session
   * - 0
     - 31:24
     - Ignored
   * - 0
     - 47:32
     - Account
   * - 0
     - 63:48
     - Instrument
   * - 1
     - 31:0
     - Price in ticks, unsigned
   * - 1
     - 63:32
     - Quantity, unsigned. For a replace, the new open quantity.
   * - 2
     - 63:0
     - Client order ID. For a cancel or replace, the ID of the order it targets. For a leg, the ID of its multi-leg order, the same in every leg.
   * - 3
     - 63:0
     - User data, echoed in a reject

A new order opens an entry under its client order ID. A cancel asks the exchange to cancel the target order. A replace asks to change the target's price and open quantity, keeping its ID, side, account and instrument. A cancel uses only the type, session, account, instrument and ID fields. Price and quantity are ignored in a cancel.

A leg carries the fields of a new order (session, account, instrument, side, price, quantity) and its own user data. The ``n`` legs of one multi-leg order are sent back to back on one lane, index 0 first, with the same session, account, ID and count. They are accepted or rejected together, and a multi-leg order that is accepted opens one entry under its ID. The rules are in Multi-leg orders.

Accepted message output
~~~~~~~~~~~~~~~~~~~~~~~

An accepted message leaves on ``ord_out`` of its own lane exactly as it was received.

Reject output
~~~~~~~~~~~~~

A reject leaves on ``rej_out`` of the lane the message arrived on. Beats 1 to 3 are the received beats 1 to 3. Beat 0 is the received beat 0 with two bytes replaced:

.. list-table::
   :header-rows: 1

   * - Beat
     - Bits
     - Field
   * - 0
     - 7:0
     - ``0x80`` ORed with the received type when it is 1, 2, 3 or 4, otherwise ``0x80``
   * - 0
     - 31:24
     - Reason code (see Reject reasons)

For a message with fewer than four beats, beats that were not received are sent as zero. For a message with more than four beats, the first four beats are used and the rest are discarded.

Execution report input
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Beat
     - Bits
     - Field
   * - 0
     - 7:0
     - Type: ``0x20`` acknowledged, ``0x21`` partial fill, ``0x22`` full fill, ``0x23`` cancelled, ``0x24`` replaced, ``0x25`` rejected, ``0x26`` outside fill
   * - 0
     - 15:8
     - For a rejected report, the type of the rejected request (1 new, 2 cancel, 3 replace). Ignored otherwise.
   * - 0
     - 23:16
     - For a fill of a multi-leg order, the index of the leg filled. Ignored otherwise.
   * - 0
     - 63:24
     - Ignored
   * - 1
     - 31:0
     - Fill price in ticks (fills only)
   * - 1
     - 63:32
     - Fill quantity (fills only)
   * - 2
     - 63:0
     - Client order ID, for a multi-leg order the ID of the order
   * - 3
     - 63:0
     - Ignored

A multi-leg order is acknowledged, cancelled and rejected as a whole, and it is filled leg by leg. The rejected report of its new request names request type 1.

An outside fill reports a fill that reached the firm from a venue that the gate does not route. It names no order, and its beat 0 and beat 1 are laid out as for an order:

.. list-table::
   :header-rows: 1

   * - Beat
     - Bits
     - Field
   * - 0
     - 7:0
     - Type ``0x26``
   * - 0
     - 8
     - Side: 0 buy, 1 sell
   * - 0
     - 31:9
     - Ignored
   * - 0
     - 47:32
     - Account
   * - 0
     - 63:48
     - Instrument
   * - 1
     - 31:0
     - Fill price in ticks
   * - 1
     - 63:32
     - Fill quantity
   * - 2, 3
     - 63:0
     - Ignored

Market-data input
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Beat
     - Bits
     - Field
   * - 0
     - 7:0
     - Type: ``0x30`` trade, ``0x31`` quote, ``0x32`` status
   * - 0
     - 47:8
     - Ignored for a trade or quote. For a status, see below.
   * - 0
     - 63:48
     - Instrument
   * - 1
     - 31:0
     - Trade price, or bid for a quote, in ticks. For a status, the published low edge.
   * - 1
     - 63:32
     - Trade size (ignored), or ask for a quote. For a status, the published high edge.
   * - 2, 3
     - 63:0
     - Ignored

A status message carries the listing's trading state under a limit-up and limit-down plan (see Limit-up and limit-down plan). Its beat 0 has these fields besides the type and the instrument:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 11:8
     - State: 1 ``NONE``, 2 ``CONTINUOUS``, 3 ``AUCTION``, 4 ``HALTED``
   * - 15:12
     - Extension count ``e`` of the auction, 0 to 7
   * - 47:16
     - Auction reference price ``P`` in ticks

Order checks
------------

Every message that reaches ``tlast`` on an order lane gets exactly one outcome on that lane: it is forwarded on ``ord_out`` or answered on ``rej_out``. The only exception is a leg held for its group when the block is reset (see Reset). When several checks fail, the reject carries the lowest reason code among them.

Reject reasons
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Applies to
     - Fails when
   * - 1
     - ``MALFORMED``
     - all
     - The message does not have exactly four beats, or ``tkeep`` is not all ones on a beat.
   * - 2
     - ``FIELD``
     - all
     - The type is not 1, 2, 3 or 4, or the session, account or instrument is not below the build's count, or a new order, replace or leg has a price or quantity of zero, or a leg that would open a group has a count outside 2 to 4.
   * - 3
     - ``KILL``
     - new, replace, leg
     - The kill state was active in the arrival cycle (see Kill switch).
   * - 4
     - ``INSTRUMENT``
     - new, replace, leg
     - The instrument's record is not valid.
   * - 5
     - ``RESTRICTED``
     - new, replace, leg
     - The instrument is restricted.
   * - 6
     - ``DUPLICATE``
     - new, group
     - An open order has the same client order ID.
   * - 7
     - ``UNKNOWN_ORDER``
     - cancel, replace
     - No open order has the target ID.
   * - 8
     - ``MISMATCH``
     - replace
     - The side, account or instrument differs from the target's, or the security of the instrument as read at the replace's arrival differs from the security that the target recorded.
   * - 9
     - ``PENDING``
     - cancel, replace
     - A cancel finds a cancel pending on the target. A replace finds a cancel or a replace pending on the target.
   * - 10
     - ``BUSY``
     - replace
     - An execution report was applied to the target, or the target was opened, in the cycles from ``C - 8`` to ``C``, where ``C`` is the replace's commit cycle.
   * - 11
     - ``PRICE_BAND``
     - new, replace, leg
     - The instrument's band is not valid, or the price is below its low or above its high.
   * - 12
     - ``MAX_QTY``
     - new, replace, leg
     - The quantity is above the instrument's maximum quantity.
   * - 13
     - ``MAX_NOTIONAL``
     - new, replace, leg, group
     - The notional does not fit in 63 bits, or is above the instrument's maximum notional. For a group, also when its buy total or its sell total does not fit in 63 bits.
   * - 14
     - ``THR_SESSION``
     - new, replace, group
     - The session's throttle does not conform.
   * - 15
     - ``THR_ACCOUNT``
     - new, replace, group
     - The account's throttle does not conform.
   * - 16
     - ``OPEN_BUY``
     - new, replace (buy), group with a buy leg
     - The open-buy limit would be exceeded.
   * - 17
     - ``OPEN_SELL``
     - new, replace (sell), group with a sell leg
     - The open-sell limit would be exceeded.
   * - 18
     - ``LONG``
     - new, replace (buy), group with a buy leg
     - The long limit would be exceeded.
   * - 19
     - ``SHORT``
     - new, replace (sell), group with a sell leg
     - The short limit would be exceeded.
   * - 20
     - ``TABLE_FULL``
     - new, group
     - All sixteen candidate slots of the open-order table are occupied.
   * - 21
     - ``LEG_SEQUENCE``
     - all
     - The message breaks the sequence of legs on its lane, or is a leg held for a group that was broken or timed out (see Multi-leg orders).
   * - 22
     - ``GROUP_FULL``
     - group
     - Every leg record is taken.
   * - 23
     - ``GROUP_REPLACE``
     - replace
     - The target is a multi-leg order.
   * - 24
     - ``POSITION_LONG``
     - new (buy), replace (buy), group with a buy leg
     - The maximum long of a security would be exceeded (see Positions across venues).
   * - 25
     - ``POSITION_SHORT``
     - new (sell), replace (sell), group with a sell leg
     - The maximum short of a security would be exceeded.
   * - 26
     - ``HALTED``
     - new, replace, leg
     - The instrument's plan state is ``HALTED``, or ``UNKNOWN`` while its ``PLAN_REQUIRED`` flag is set (see Limit-up and limit-down plan).
   * - 27
     - ``LIMIT_UP``
     - new (buy), replace (buy), leg (buy)
     - The plan state is ``CONTINUOUS`` or ``AUCTION`` and the price is above the plan's high edge.
   * - 28
     - ``LIMIT_DOWN``
     - new (sell), replace (sell), leg (sell)
     - The plan state is ``CONTINUOUS`` or ``AUCTION`` and the price is below the plan's low edge.
   * - 29
     - ``SELF_TRADE``
     - new, replace, group
     - The order, or a leg of the group, would cross a live level of the account's self-trade group or previous group, or two legs of the group cross each other (see Self-trade prevention).
   * - 30
     - ``STP_LEVELS``
     - new, replace, group
     - The account has a self-trade group and an order or leg finds no level slot (see Self-trade prevention).

A cancel is checked only for ``MALFORMED``, ``FIELD``, ``UNKNOWN_ORDER`` and ``PENDING``. Cancels pass the kill switch and are never throttled. A replace whose target is a multi-leg order is not checked for ``MISMATCH``, ``PENDING``, ``BUSY`` or exposure, so its reason is the lowest of ``MALFORMED``, ``FIELD``, ``KILL``, ``INSTRUMENT``, ``RESTRICTED``, ``PRICE_BAND``, ``MAX_QTY``, ``MAX_NOTIONAL``, ``THR_SESSION``, ``THR_ACCOUNT``, ``GROUP_REPLACE``, ``HALTED``, ``LIMIT_UP`` and ``LIMIT_DOWN`` that fail.

A group is checked as a whole. Its reason is the lowest code among the lane reasons of all its legs (``MALFORMED`` to ``RESTRICTED``, ``PRICE_BAND`` to ``MAX_NOTIONAL`` and ``HALTED`` to ``LIMIT_DOWN``, each leg on its own instrument) and the group checks at its commit (``DUPLICATE``, ``MAX_NOTIONAL`` on its totals, ``THR_SESSION``, ``THR_ACCOUNT``, ``OPEN_BUY`` to ``SHORT``, ``TABLE_FULL``, ``GROUP_FULL``, ``POSITION_LONG``, ``POSITION_SHORT``, ``SELF_TRADE`` and ``STP_LEVELS``). Every leg of a rejected group carries that reason. ``LEG_SEQUENCE`` is not ranked with the others: the messages of a broken sequence are not checked, and every one of them carries ``LEG_SEQUENCE``. The full order of precedence is therefore the code order from 1 to 20, then ``GROUP_FULL``, ``GROUP_REPLACE``, ``POSITION_LONG``, ``POSITION_SHORT``, ``HALTED``, ``LIMIT_UP``, ``LIMIT_DOWN``, ``SELF_TRADE`` and ``STP_LEVELS``, with ``LEG_SEQUENCE`` replacing every other reason in the units where it applies. A replace whose target is a multi-leg order gets no share check and no self-trade check.

Serial order and commit
~~~~~~~~~~~~~~~~~~~~~~~

Messages from all order lanes are processed in units as if one unit at a time, in order of arrival cycle and, within a cycle, of lane index. A single message is a unit of its own, and the legs of a multi-leg order, or the legs and message of a broken sequence, make one unit whose arrival is that of its last message or of its timeout (see Multi-leg orders). Malformed messages take their place in this order too. The issue cycle ``I`` of each unit follows from that order:

``I(k) = max(A(k) + 2, I(k-1) + 1)``

The commit cycle is ``C = I + 9``. At the commit, every check is evaluated against the state left by every earlier commit, of orders and of execution reports (see Execution reports for their commit cycle). If every check passes, the message or group is accepted and its updates (open-order table, leg record, throttles, exposure, share reservations, level references) are applied at once. A rejected unit changes no state, and a unit of a broken sequence is always rejected.

The instrument record, the band, the plan entry and the security limits that a new order, replace or leg is checked against are those in force in its own arrival cycle (see Visibility). Account limits, throttle parameters and self-trade groups are those in force in the unit's issue cycle.

Pass latency
~~~~~~~~~~~~

The outcomes of a unit with arrival ``A`` are numbered ``i`` from 0 in arrival order of their messages (for a group, in leg order). The first beat of outcome ``i``, accept or reject, is presented on its output in cycle ``A + 20 + 4i``, provided the output's ``tready`` has not held back an earlier message of the lane. When it has, the first beat is presented in the cycle after the previous message's last beat is transferred on that output, or in ``A + 20 + 4i`` if that is later. Every outcome of a unit goes to the same output. Without backpressure, the pass latency from last beat in to first beat out is exactly 20 cycles for a single four-beat message, and a group's ``n`` outcomes leave back to back from ``A + 20``. For a runt, or a longer message, whose ``tlast`` the lane held, the latency counts from the end of the hold, which is its arrival, so it is 21 to ``19 + 4k`` cycles after the beat's transfer (21 to 23 when ``k = 1``). The outcomes on each output of a lane leave in arrival order of their units. Under backpressure they are delayed, never reordered or lost. The two outputs of a lane are independent, so a reject can leave ahead of an earlier accept that is held back by ``ord_out_tready``.

Notional and collar
~~~~~~~~~~~~~~~~~~~

Tick size ``t`` is the value of one price tick in account currency units, from the instrument record. The notional of a new order, replace or leg is ``price * quantity * t``, computed exactly. Its unit notional is ``price * t`` (48 bits). The notional must be below ``2^63`` and not above the instrument's maximum notional. Each leg is checked against its own instrument. The buy total ``Db`` of a group is the exact sum of the notionals of its buy legs, and the sell total ``Ds`` that of its sell legs. Each must be below ``2^63``. The instrument's maximum notional applies to each leg, not to the totals.

Exposure
~~~~~~~~

Each account has four limits in currency units (63 bits each): maximum open buy, maximum open sell, maximum long and maximum short. The gate keeps per account the open buy and open sell reservations and the position (signed, saturating at plus and minus ``2^63 - 1``).

Every open order reserves an amount that is a function of its entry:

* Without a replace pending, ``R = Ql * ul``, where ``Ql`` is the live open quantity and ``ul`` the live unit notional.
* With a replace pending, ``R = max(Ql, Qp) * max(ul, up)``, where ``Qp`` and ``up`` are the pending open quantity and unit notional.

``R`` saturates at ``2^63 - 1``. A multi-leg order reserves on each side separately. Its buy reservation is ``Rb = sum(Qj * uj)`` over its buy legs ``j`` that are not done, where ``Qj`` is the leg's remaining quantity and ``uj`` its unit notional, and its sell reservation ``Rs`` is the same sum over its sell legs. The open buy (or sell) of an account is always the sum of ``R`` over its open buy (or sell) orders plus the sum of ``Rb`` (or ``Rs``) over its open multi-leg orders. Each event changes it by exactly the change in these amounts.

A message with side buy and amount ``d`` passes if both hold, with exact signed arithmetic:

* ``open_buy + d <= max_open_buy`` (else ``OPEN_BUY``)
* ``position + open_buy + d <= max_long`` (else ``LONG``)

A sell passes if ``open_sell + d <= max_open_sell`` (else ``OPEN_SELL``) and ``open_sell - position + d <= max_short`` (else ``SHORT``).

A group is checked on both sides in its one commit. If it has a buy leg, ``open_buy + Db <= max_open_buy`` (else ``OPEN_BUY``) and ``position + open_buy + Db <= max_long`` (else ``LONG``). If it has a sell leg, ``open_sell + Ds <= max_open_sell`` (else ``OPEN_SELL``) and ``open_sell - position + Ds <= max_short`` (else ``SHORT``). A side with no leg is not checked. An accepted group adds ``Db`` to the open buy and ``Ds`` to the open sell of its account in its commit cycle.

For a new order, ``d`` is its notional. For a replace, ``R_old = Ql * ul`` and ``R_new = max(Ql, Qp) * max(ul, up)`` are taken from the target with ``Qp`` the replace's quantity and ``up`` its unit notional. If ``R_new <= R_old`` the replace passes the exposure checks whatever the limits, and reserves nothing. Otherwise ``d = R_new - R_old``. A limit lowered below current exposure therefore rejects every increase, lets every cancel and every replace that does not increase ``R`` through, and changes no reservation.

The open buy and sell that an order or group is checked against include every earlier accepted order and group exactly. The releases and position changes of execution reports are included when the report's merge cycle ``R`` satisfies ``R + 16 <= I`` for the order's issue cycle ``I``, and not otherwise.

Open-order table
~~~~~~~~~~~~~~~~

The table holds open orders keyed by the full 64-bit client order ID. It has four banks, each with ``S`` sets (1,024 small, 8,192 large, 64 reduced) of four ways, so an ID has sixteen candidate slots. The set of ID ``x`` in bank ``b`` has bit ``j`` equal to the parity of ``x & H[b][j]`` for ``j`` from 0 to ``log2(S) - 1``. The masks ``H`` are listed in the appendix.

The table is sized for the committed number of open orders, but no reject is tied to that number. A new order is refused only by ``TABLE_FULL``. An accepted new order takes a free slot. The bank is the one whose candidate set has the most free ways, the lowest bank on ties, and the way is the lowest free way of that set. A slot is free when it has never been used since reset or its order has closed. The entry holds the ID, side, account, instrument, the instrument's security and tick size as read at the order's arrival, state (pending new or live), the cancel-pending and replace-pending flags, the live terms (``Ql``, ``ul``) and, while a replace is pending, the pending terms (``Qp``, ``up``). A new order starts pending new with ``Ql`` its quantity and ``ul`` its unit notional.

An accepted cancel sets cancel pending. An accepted replace sets replace pending with ``Qp`` the replace's quantity and ``up`` its unit notional.

An accepted group takes one slot under its ID by the same rule, and one leg record. Its entry holds the ID, the account, the state (pending new or live), the cancel-pending flag and the index of its leg record. The leg record holds the count ``n`` and, per leg, the side, the security, the tick size, the unit notional ``uj``, the remaining quantity ``Qj`` (at first the leg's quantity) and a done flag. Groups and single orders share the ID space, so a new order whose ID is that of an open group is a ``DUPLICATE``, and so is a group whose ID is that of an open order. A cancel that targets a group is checked and applied as for a single order and cancels every leg. A replace that targets a group is rejected with ``GROUP_REPLACE``.

The leg records are a pool of the build's size. A group is rejected with ``GROUP_FULL`` when, in its commit cycle ``C``, no record is free. A record is taken at the commit of the group that took it and freed when the group closes, and a freed record can be taken again as the Visibility table states. The number of free records in cycle ``C`` is the build's count, minus the groups accepted before ``C``, plus the records freed early enough to be seen in ``C``. Which record a group takes is not visible at the ports.

Execution reports
~~~~~~~~~~~~~~~~~

A report is malformed when it does not have exactly four beats, ``tkeep`` is not all ones on a beat, the type is not ``0x20`` to ``0x26``, a rejected report names a request type other than 1, 2 or 3, a fill or an outside fill has a price or quantity of zero, or an outside fill names an account or instrument that is not below the build's count. Malformed reports are dropped and counted.

Well-formed reports from all report lanes are merged into one stream in order of arrival cycle and, within a cycle, of lane index. The merge cycle of each report is ``R(k) = max(A(k) + 2, R(k-1) + 1)``, and its commit cycle is ``R + 9``. When an order and a report commit in the same cycle, the report is applied first.

A report other than an outside fill is looked up by ID among open orders (outside fills are described in Positions across venues). If none has the ID, it is dropped and counted as unknown. Otherwise it is applied if the entry's state expects it, and dropped and counted as unexpected if not:

.. list-table::
   :header-rows: 1

   * - Report
     - Expected when
     - Effect on the entry
   * - Acknowledged
     - pending new
     - State live
   * - Partial fill of ``q`` at ``p``
     - open
     - ``Ql = max(Ql - q, 0)``, and ``Qp = max(Qp - q, 0)`` if a replace is pending. State live.
   * - Full fill of ``q`` at ``p``
     - open
     - Order closes
   * - Cancelled
     - open
     - Order closes
   * - Replaced
     - replace pending
     - ``Ql = Qp``, ``ul = up``, replace pending cleared, state live
   * - Rejected, request new
     - pending new
     - Order closes
   * - Rejected, request cancel
     - cancel pending
     - Cancel pending cleared
   * - Rejected, request replace
     - replace pending
     - Replace pending cleared, pending terms dropped

An applied report releases ``R_before - R_after`` from the open buy or sell of the entry's account (a closed order has ``R_after = 0``). A fill of ``q`` at ``p`` also moves the position by ``q * p * t`` with the tick size ``t`` recorded in the entry when it opened, up for a buy and down for a sell, saturating.

A report for a multi-leg order finds its entry by the order's ID in the same way. A fill names its leg ``j`` in beat 0, and the other reports apply to the whole order and ignore that field:

.. list-table::
   :header-rows: 1

   * - Report
     - Expected when
     - Effect on the group
   * - Acknowledged
     - pending new
     - State live
   * - Partial fill of ``q`` at ``p`` on leg ``j``
     - open, ``j < n`` and leg ``j`` not done
     - ``Qj = max(Qj - q, 0)``, state live
   * - Full fill of ``q`` at ``p`` on leg ``j``
     - open, ``j < n`` and leg ``j`` not done
     - Leg ``j`` done and ``Qj = 0``, state live. The order closes when every leg is done.
   * - Cancelled
     - open
     - Order closes
   * - Replaced
     - never
     -
   * - Rejected, request new
     - pending new
     - Order closes
   * - Rejected, request cancel
     - cancel pending
     - Cancel pending cleared
   * - Rejected, request replace
     - never
     -

A fill whose leg index is ``n`` or more, or names a leg already done, is dropped and counted as unexpected. An applied report releases, for every leg, ``(Qj_before - Qj_after) * uj`` from the open buy or sell of the leg's side, where a closed order has ``Qj_after = 0`` on every leg. A partial fill therefore releases ``min(q, Qj) * uj``, a full fill releases ``Qj * uj``, and a cancel or reject of the new order releases what every leg still holds, on both sides in one update. A fill of ``q`` at ``p`` moves the position by ``q * p * tj`` with leg ``j``'s recorded tick size, up for a buy leg and down for a sell leg, saturating. A report that commits before the group's commit, or in the same cycle, finds no entry and is counted as unknown, as is any report after the group has closed. A report that arrives before the group's commit but commits after it is applied to the group.

The leg record is read after the entry is found, within the same report pipeline, so the commit cycle ``R + 9`` and the exposure visibility ``R + 16`` are the same for every report.

Throttles
~~~~~~~~~

Each session and each account has a token bucket in theoretical-arrival-time form, with interval ``T`` and tolerance ``B`` in nanoseconds (32 bits each) and a 64-bit theoretical arrival time ``TAT`` that is zero after reset. A new order or replace takes one token and a group takes ``n``, one per leg. With time ``t`` (``time_ns`` sampled in the arrival cycle, for a group that of its last leg), a message or group taking ``m`` tokens conforms to a bucket when ``T = 0`` or ``TAT + (m - 1) * T <= t + B``, in exact arithmetic. An accepted new order, replace or group sets ``TAT = max(TAT, t) + m * T`` in both its session's and its account's bucket, unless ``T = 0`` for that bucket. With ``m = 1`` this is the rule for single orders.

Kill switch
~~~~~~~~~~~

The kill state in cycle ``n`` is ``kill_i`` sampled in cycle ``n`` ORed with ``CTRL.KILL`` as in force in cycle ``n`` (see Visibility). A new order or replace is rejected with ``KILL`` when the kill state was active in its arrival cycle. A leg takes ``KILL`` in the same way, so a group is rejected with ``KILL`` when the kill state was active in the arrival cycle of any of its legs. Cancels pass, and nothing is cancelled by the gate.

Multi-leg orders
----------------

A multi-leg order, or group, is two to four legs that must reach the exchange together or not at all. Its legs are sent back to back on one lane. Each leg is checked in the lane as a new order at its own arrival (``FIELD``, ``KILL``, ``INSTRUMENT``, ``RESTRICTED``, ``PRICE_BAND``, ``MAX_QTY``, ``MAX_NOTIONAL``, ``HALTED``, ``LIMIT_UP`` and ``LIMIT_DOWN`` on its own instrument), and the lane holds legs 0 to ``n - 2`` with their results. The group then takes one place in the serial order at the arrival of its last leg, with one issue and one commit in which its ID, leg record, throttles and exposure are checked, and its ``n`` outcomes leave back to back on one output.

Lane sequence
~~~~~~~~~~~~~

Each order lane is idle or has one group open. A group is open in the cycles after the arrival of its leg 0, up to and including the arrival of its unit. While a group of ``n`` legs is open and ``j`` legs are held, the lane expects leg ``j`` with count ``n`` and the group's session, account and ID. Every arrival is classified from its received type, leg index, leg count, session, account and ID, whether or not the message is malformed, and fields of beats that were not received are taken as zero.

.. list-table::
   :header-rows: 1

   * - Lane
     - Arrival
     - Result
   * - idle
     - Leg with index 0 and count 2 to 4
     - Opens a group with that count, session, account and ID, and holds the leg
   * - idle
     - Leg with an index other than 0
     - Broken-sequence unit of one message, rejected with ``LEG_SEQUENCE``
   * - idle
     - Any other message, a leg with index 0 and a count outside 2 to 4 included
     - Single unit, checked as usual (such a leg fails ``FIELD``)
   * - open
     - Leg ``j`` with count ``n`` and the group's session, account and ID, ``j < n - 1``
     - Holds the leg
   * - open
     - The same with ``j = n - 1``
     - Group unit of ``n`` legs. The lane becomes idle.
   * - open
     - Any other message
     - Unit of the held legs and this message, rejected with ``LEG_SEQUENCE``. The lane becomes idle.
   * - open
     - Timeout expiry
     - Unit of the held legs, rejected with ``LEG_SEQUENCE``. The lane becomes idle.

A message that breaks a sequence is never checked or applied on its own, whether it is a new order, a cancel, a replace or leg 0 of another group. After a broken sequence the lane is idle, so the remaining legs of the broken group arrive with indices other than 0 and are rejected one at a time with ``LEG_SEQUENCE``. Such a stray leg, with an index other than 0 on an idle lane, is a broken-sequence unit of one message and counts in ``GRP_BROKEN``.

A leg with a fault of its own (``MALFORMED``, or ``FIELD`` for a range or a zero price or quantity) takes its place in the group when its type, index, count, session, account and ID fit, and the group is then rejected with the lowest reason among its legs and checks. Side, instrument, price and quantity are free in every leg, and two legs may name the same instrument.

Units
~~~~~

.. list-table::
   :header-rows: 1

   * - Unit
     - Arrival ``A``
     - Outcomes ``k``
     - Result
   * - Single message
     - The message
     - 1
     - Its own checks
   * - Group
     - Its last leg
     - ``n``
     - Accepted, or every leg rejected with the group's reason (see Reject reasons)
   * - Broken sequence
     - The breaking message
     - held legs + 1
     - Every message rejected with ``LEG_SEQUENCE``
   * - Timeout
     - The expiry
     - held legs
     - Every leg rejected with ``LEG_SEQUENCE``

Every unit takes one place in the serial order, issues and commits by the rules of Serial order and commit, and releases outcome ``i`` from ``A + 20 + 4i`` (see Pass latency). A broken-sequence or timeout unit changes no state. The outcomes of a unit are its held legs in index order followed by its last message. The lane's next arrival comes no earlier than ``A + 4k`` (see Streams), so every lane yields at most one unit every four cycles.

Timeout
~~~~~~~

While a group is open, the lane counts the cycles after the arrival ``Ah`` of its latest held leg in which ``ord_in_tready`` is high. The group times out in the first cycle ``E`` after ``Ah`` in which ``ord_in_tready`` is high, no ``tlast`` is transferred on the lane and the count, cycle ``E`` included, is at least ``max(LEG_TIMEOUT, 4)`` with ``LEG_TIMEOUT`` as in force in ``E``. ``E`` is the arrival of the timeout unit. A ``tlast`` transferred in the expiry cycle is an arrival of its own and takes precedence, so the group does not time out. Cycles in which the lane holds ``ord_in_tready`` low, for a held runt, before a fourth beat or for egress credit, are not counted, so the gate's own backpressure never breaks a well-formed group. Because the count must reach at least 4, the lane never holds a ``tlast`` or a fourth beat in the expiry cycle.

Timing of a group
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Cycle
     - Event
   * - ``Aj``, arrival of leg ``j``
     - Instrument record (with ``PLAN_REQUIRED``), band, plan entry and kill state of leg ``j``
   * - ``A``, arrival of the last leg
     - ``time_ns`` of the group
   * - ``I = max(A + 2, I_prev + 1)``
     - Issue. Account limits and throttle parameters.
   * - ``C = I + 9``
     - Commit: every check, and on accept the entry, the leg record, the throttles and both reservations
   * - ``A + 18 + 4i``
     - Outcome ``i`` written into its egress buffer
   * - ``A + 20 + 4i``
     - First beat of outcome ``i``, with the output ready
   * - ``A + 4n``
     - Earliest arrival of the lane's next message

For example, a two-leg group whose legs arrive in cycles 100 and 104 on an otherwise idle gate issues in 106 and commits in 115. Its outcomes begin in 124 and 128. A message whose first three beats come in 105 to 107 finds ``ord_in_tready`` low in 108 to 111 and transfers its ``tlast`` in 112, which is its arrival, so its outcome leaves in 132.

Special cases
~~~~~~~~~~~~~

* A reset discards the held legs, which get no outcome (see Reset).
* A kill state that is active at the arrival of any leg rejects the group with ``KILL``, or with a lower reason of another leg. A kill during a broken sequence changes nothing, because every message of the unit carries ``LEG_SEQUENCE``.
* A cancel of the group's ID that commits before the group finds no order and fails ``UNKNOWN_ORDER``. Reports that commit before the group are counted as unknown.
* A replace of an open group fails ``GROUP_REPLACE`` and changes nothing.
* A fill for a leg index of ``n`` or more, or for a leg already done, is counted as unexpected.
* Changing ``LEG_TIMEOUT`` while a group is open changes the threshold from the cycle the write takes effect. The count is not restarted.

Positions across venues
-----------------------

A security can trade on several venues, and each listing is an instrument of its own. Every instrument record names its security, so the listings of one security share a number. The gate keeps per security an open buy and an open sell in shares, summed over every account and every venue, and a position in shares. Each security has a maximum long and a maximum short in shares and an enable flag, and every new order, replace and multi-leg order is checked against them in its one commit, in the serial order of the units. The account limits of Exposure are unchanged and apply beside the share limits.

Securities
~~~~~~~~~~

The security of an instrument is the low ``log2(S)`` bits of ``INS_SECURITY`` as committed with the record, where ``S`` is the build's security count (512 small, 4,096 large, 16 reduced). The security limits record holds the maximum long and the maximum short (63 bits each, in shares) and ``ENABLE``. It is staged and committed as one record (see Registers), and every replica of it is written in one cycle. A new order, replace or leg reads its instrument's security and then that security's limits, both as in force in its own arrival cycle. A security whose ``ENABLE`` is clear is not checked, but its open quantities and its position are kept exactly as for any other.

Share reservation
~~~~~~~~~~~~~~~~~

Every open order reserves shares on the security that it recorded at its commit, on its side:

* A single order reserves ``Ql``, or ``max(Ql, Qp)`` while a replace is pending.
* A multi-leg order reserves ``Qj`` on leg ``j``'s security and side for every leg ``j`` that is not done.

The open buy of security ``s`` is the sum of these reservations over every open buy order and buy leg on ``s``, and the open sell likewise. Every event changes them by exactly the change in the reservations. An accepted new order adds its quantity, an accepted group adds each leg's quantity on its leg's security and side, and an accepted replace adds ``max(Qp - Ql, 0)``.

Share check
~~~~~~~~~~~

In the commit, each leg ``k`` of the unit (a new order or replace is leg 0) is checked against the limits that it read at its own arrival, when their ``ENABLE`` was set. Let ``s`` be the leg's security and ``d`` its share amount:

* For a new order, ``d`` is its quantity.
* For a leg of a group, ``d`` is the sum of the quantities of every leg of the group with the same security and side as leg ``k``, leg ``k`` included. A buy on one venue and a sell on another venue of the same security are therefore checked each on its own side.
* For a replace, ``d = Qp - Ql`` with ``Ql`` the target's live open quantity at the commit. If ``Qp <= Ql`` the replace passes the share checks whatever the limits and reserves nothing.

A buy leg passes if ``position(s) + open_buy(s) + d <= max_long``, else it fails ``POSITION_LONG``. A sell leg passes if ``open_sell(s) - position(s) + d <= max_short``, else it fails ``POSITION_SHORT``. The arithmetic is exact and signed. A unit fails ``POSITION_LONG`` when any of its buy legs fails, and ``POSITION_SHORT`` when any of its sell legs fails and none of its buy legs. A replace whose target is a multi-leg order gets no share check.

The open quantities that a unit is checked against include every earlier accepted unit exactly. The releases and position changes of execution reports are included when ``R + 16 <= I``, and not otherwise, as in Exposure.

A replace must name an instrument whose security, as read at the replace's arrival, is the security that its target recorded, or it fails ``MISMATCH``. An order opened before its instrument was moved to another security can therefore still be cancelled and filled, but not replaced.

Report releases and positions
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every applied report releases the share reservation of its entry before the report minus the one after it, on the recorded security and side, and a closed order reserves nothing. For a multi-leg order this is done per leg, each on its own security and side, so a cancel releases every leg's remainder in one report. A fill of ``q`` moves the position of the recorded security by ``q``, up for a buy and down for a sell, even where ``q`` exceeds what the order still had open, and a fill of leg ``j`` uses leg ``j``'s security and side. Positions are signed 64-bit values that saturate at plus and minus ``2^63 - 1``.

Outside fills
~~~~~~~~~~~~~

An outside fill of ``q`` at ``p`` takes one merge slot among the reports, by the rule ``R(k) = max(A(k) + 2, R(k-1) + 1)``, and is not looked up in the open-order table. It is evaluated at ``R + 9`` against the report copy of its instrument record (``VALID``, tick size and security), which sees the instrument commits with ``W <= R - 3``. If the instrument is not valid, the outside fill is dropped and counted in ``OUT_DROPPED``. Otherwise it is applied and counted in ``OUT_APPLIED``: it moves the position of the instrument's security by ``q`` and the position of its account by ``q * p * t`` with the instrument's tick size ``t``, up for a buy and down for a sell, both saturating, and it releases nothing. Its effects are seen by orders with ``R + 16 <= I``. Outside fills are not counted in ``RPT_APPLIED`` or ``RPT_UNKNOWN``, and malformed ones are counted in ``RPT_MALFORMED``. Start-of-day positions are loaded as outside fills.

Share read
~~~~~~~~~~

A write of ``SEC_READ`` takes a snapshot of the position, open buy and open sell of security ``SEC_INDEX``. Its write response is held until the snapshot registers are loaded, so every read that follows the response returns the new snapshot. With ``T`` the cycle in which the write is accepted and ``W`` its cycle (the cycle before ``bvalid`` is first asserted), ``W`` lies between ``T + 5`` and ``T + 10``. The snapshot counts every order commit with ``C <= W - 4`` and every report and outside fill with ``R <= W - 21``, and no later ones. It is taken of the ``SEC_INDEX`` in force when the ``SEC_READ`` write is accepted. An index at or above the build's count loads zero into all three snapshots. A ``SEC_READ`` written during the initialization waits for its end, as a commit does.

Volatility band
---------------

Every well-formed trade or quote updates its instrument's volatility state and writes a new band for it. A well-formed status updates only the gap flag of the state and writes the plan entry (see Limit-up and limit-down plan). A message is malformed when it does not have exactly four beats, ``tkeep`` is not all ones on a beat, the type is not ``0x30``, ``0x31`` or ``0x32``, the instrument is not below the build's count, a trade price is zero, a quote has a zero bid or ask or a bid above the ask, or a status breaks a rule of Status message. Malformed messages are dropped and counted. The instrument's valid flag is not checked on this path.

Merge
~~~~~

Well-formed messages (trades, quotes and statuses) from all market-data lanes merge into one stream in order of arrival cycle and, within a cycle, of lane index. The merge cycle of each update is ``U(k) = max(A(k) + 2, U(k-1) + 1)``.

State
~~~~~

Each instrument keeps the following, all zero after reset:

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``last_valid``, ``last``
     - 1, 32
     - Last trade price
   * - ``ref_valid``, ``ref``
     - 1, 32
     - Reference price
   * - ``n``
     - 11
     - Tick changes seen during warm-up
   * - ``kw``
     - 4
     - Warm-up exponent, recorded at the first tick change
   * - ``ew``
     - 1
     - Exponentially weighted form active
   * - ``m1``
     - 34, signed
     - Warm-up: sum of tick changes. Weighted form: mean, 16 fraction bits.
   * - ``m2``
     - 48
     - Warm-up: sum of squared tick changes. Weighted form: mean square, 16 fraction bits.
   * - ``gap``
     - 1
     - The listing is in an auction or halted, so trades do not enter the variance

Updates
~~~~~~~

The effective exponent ``k`` of a class is its ``K`` field clamped to 4 to 10. Shifts written ``>>>`` are arithmetic (rounding toward minus infinity), and ``>>`` is logical.

A trade at price ``p``:

0. If ``gap`` is set, it sets ``last = p``, ``ref = p`` and ``ref_valid``, leaves ``last_valid`` clear, and changes nothing else.
1. If ``last_valid`` is clear, it sets ``last = p``, ``last_valid``, ``ref = p`` and ``ref_valid``, and nothing else.
2. Otherwise the tick change is ``d = p - last``, saturated to the signed 16-bit range. It sets ``last = p``, ``ref = p`` and ``ref_valid``.
3. If ``ew`` is clear, the cumulative form is updated. When ``n = 0``, ``kw`` is set to the class's ``k``. Then ``n = n + 1``, ``m1 = m1 + d`` and ``m2 = m2 + d*d``. If the new ``n`` equals ``2^kw``, the state converts to the weighted form in the same update: ``m1 = m1 << (16 - kw)``, ``m2 = m2 << (16 - kw)`` and ``ew`` is set.
4. If ``ew`` was already set, the weighted form is updated with the class's current ``k``: ``m1 = m1 - (m1 >>> k) + (d << (16 - k))`` and ``m2 = m2 - (m2 >> k) + ((d*d) << (16 - k))``.

The cumulative form gives the same mean and variance as Welford's update in exact arithmetic. Exact integer sums are kept instead, so that every loop-carried field takes one addition per update. Recording ``kw`` at the first tick change keeps the conversion a shift when a class's ``K`` is changed during warm-up.

A quote with bid ``b`` and ask ``a`` sets ``ref = (b + a) >> 1`` (sum taken in 33 bits) and ``ref_valid``, and changes nothing else.

A status of ``AUCTION`` or ``HALTED`` sets ``gap`` and clears ``last_valid``. A status of ``NONE`` or ``CONTINUOUS`` clears ``gap``. A status changes nothing else in the state and writes no band. Trades printed during an auction or a halt, and the reopening print, therefore never enter the variance: after ``gap`` clears, the next trade only sets the last price, as the first trade after reset does.

Variance and band
~~~~~~~~~~~~~~~~~

After each trade or quote, and for each re-band operation, the band is computed from the new state. ``RECIP[n] = floor(2^24 / n)``.

1. The variance is defined when ``ew`` is set or ``n >= 2``.
2. With ``ew`` set, ``mean = m1`` and ``msq = m2``. Otherwise ``mean = (m1 * RECIP[n]) >>> 8`` and ``msq = (m2 * RECIP[n]) >> 8``.
3. ``var = msq - ((mean * mean) >> 16)``, or 0 if that is negative. It is an unsigned 48-bit value with 16 fraction bits.
4. ``sigma = floor(sqrt(var))``, 24 bits with 8 fraction bits.
5. ``w = (sigma * factor) >> 16``, with the class's Q4.8 ``FACTOR``. Then ``w = min(max(w, MIN_WIDTH), MAX_WIDTH)``. If the variance is not defined, ``w = MAX_WIDTH``.
6. If ``ref_valid`` is clear, the band is written not valid with low and high zero, so every new order and replace on the instrument fails ``PRICE_BAND``. Otherwise it is valid with ``low = ref - w`` saturated at 0 and ``high = ref + w`` saturated at ``2^32 - 1``.

The class parameters and the instrument's class used are those in force in the update's merge cycle.

Re-band sweep
~~~~~~~~~~~~~

A class commit or an instrument commit starts a re-band sweep, which rewrites bands that no market data may touch soon. The sweep keeps a position ``s`` and a count ``r``, both zero after reset. A commit in cycle ``W`` sets ``r`` to the number of instruments at the start of cycle ``W + 3``. In every cycle with ``r > 0`` in which no market-data update has its merge cycle, a re-band operation for instrument ``s`` takes that cycle as its merge cycle, ``s`` advances by one (wrapping to 0 after the last instrument) and ``r`` decrements. A re-band operation changes no state. It writes the band computed from the state and the parameters in force, exactly as an update does, and for an instrument whose last status is ``AUCTION`` it also writes the plan entry, with the collar computed from that status and the class parameters in force (see Limit-up and limit-down plan). At full market-data rate a sweep completes within ``2 * instruments + 40`` cycles of its commit, so a class commit re-collars every instrument in an auction within that bound: the last re-band operation of the sweep takes its merge cycle ``U`` within it, and its plan entry is seen by orders with ``A >= U + 34``.

Limit-up and limit-down plan
----------------------------

A listing is in one trading state at a time. In continuous trading under a limit-up and limit-down plan, the exchange publishes a band of prices, and the gate takes its edges as they are. In an auction (the open, a reopening after a pause, the close), orders are collared around the auction's reference price instead, and the gate computes the collar itself from per-class parameters. The collar widens at every extension of the auction. While a listing is halted, the gate takes no new order on it.

Status message
~~~~~~~~~~~~~~

The feed handler sends a status message whenever a listing changes state, extends its auction or publishes new edges. ``P`` and ``e`` are used in ``AUCTION``, and the low and high edges in ``CONTINUOUS``. Fields that the state does not use are ignored. A status is malformed, and dropped and counted as other market data is, when its framing is wrong, its instrument is not below the build's count, its state is not 1 to 4, its extension count is above 7 (in any state), it is an ``AUCTION`` with ``P = 0``, or it is a ``CONTINUOUS`` with a high edge of zero or a low edge above the high edge. A well-formed status takes one merge slot, exactly as a trade does.

States
~~~~~~

Each instrument keeps the state, ``P`` and ``e`` of its last well-formed status. The initialization sets every instrument's state to ``UNKNOWN``, a fifth state that no message carries. An instrument commit leaves the state as it is, as it leaves the volatility state.

The instrument record has a ``PLAN_REQUIRED`` flag (``INS_FLAGS`` bit 2). An instrument with the flag set and the state ``UNKNOWN`` rejects new orders, replaces and legs with ``HALTED`` until its first status, so a reset in mid-session fails closed. With the flag clear, ``UNKNOWN`` acts as ``NONE``. After every initialization of the gate, the feed handler must send the status of every listing that trades under a plan again, because the gate keeps none across a reset.

Edges
~~~~~

The plan entry of an instrument is its state with a low and a high edge, 32 bits each. A status writes it as follows:

.. list-table::
   :header-rows: 1

   * - State
     - Low edge
     - High edge
   * - ``NONE``, ``HALTED``
     - 0
     - 0
   * - ``CONTINUOUS``
     - published low
     - published high
   * - ``AUCTION``
     - ``P - w``, or 0 if ``w > P``
     - ``P + w``, or ``2^32 - 1`` if the sum does not fit in 32 bits

The collar half-width ``w`` of an auction uses the class's auction fraction ``a`` and auction step ``s`` (unsigned Q0.16, ``CLS_AUC_FRACTION`` and ``CLS_AUC_STEP``) and minimum collar width ``m`` in ticks (``CLS_AUC_MIN``):

1. ``f = min(a + e * s, 2^16 - 1)``, with the sum taken exactly.
2. ``r = (P * f + 2^15) >> 16``, the product taken exactly in 48 bits, so ``P * f / 2^16`` is rounded to the nearest tick with halves rounded up.
3. ``w = max(r, m)``.

For example, ``P = 1000``, ``a = 0x0CCD`` (5%), ``s = 0x0290`` and ``e = 2`` give ``f = 0x11ED``, ``P * f = 4,589,000``, ``r = 70`` and the edges 930 and 1070.

The class parameters and the instrument's class are those in force in the status's merge cycle, as for a band. A re-band operation of an instrument whose last status is ``AUCTION`` writes the plan entry again, from that status's ``P`` and ``e`` and the class parameters in force in its own merge cycle. Trades, quotes and re-band operations of instruments in any other state do not write the plan entry.

Check
~~~~~

Every new order, replace and leg is checked against the plan entry and the ``PLAN_REQUIRED`` flag in force in its arrival cycle:

* ``HALTED``, or ``UNKNOWN`` with the flag set, fails ``HALTED``.
* In ``CONTINUOUS`` and ``AUCTION``, a buy priced above the high edge fails ``LIMIT_UP``, and a sell priced below the low edge fails ``LIMIT_DOWN``. A price equal to an edge passes.
* ``NONE``, and ``UNKNOWN`` with the flag clear, are not checked.

The volatility band is checked in every state, ``AUCTION`` included, so an order inside the auction collar and outside the band fails ``PRICE_BAND``. Cancels are never checked for the plan. A group takes the lowest reason over all its legs and its own checks, as for every reason.

Self-trade prevention
---------------------

A firm that runs several accounts (desks, strategies, client sub-accounts) must never let two of them trade with each other, because such a trade is a wash trade. An exchange prevents this only within one of its own sessions, so the gate does it across every account and session. Each account belongs to a self-trade group, and the gate rejects a new order, replace or leg whose price would cross an open order of the same group on the same instrument and the opposite side. The incoming order is rejected and the resting order stays. The gate cancels nothing.

Groups
~~~~~~

The account record holds a group ``g`` and a previous group ``g'`` (``ACC_STP``), committed with the account's limits by ``ACC_COMMIT`` and in force for units with ``I >= W + 3``, as the limits are. Each is the low ``log2(G)`` bits of its field, where ``G`` is the build's group count (16 small, 64 large, 4 reduced). Group 0 means none. An account with ``g = 0`` and ``g' = 0`` is never checked and holds no level.

To move an account from group ``x`` to group ``y``, write ``g = y`` and ``g' = x`` in one commit. Once every order that the account opened while it was in ``x`` has closed, write ``g' = 0``. While ``g'`` is set, the account's orders are checked against the levels of both groups, so the account can never trade with its own older orders while it moves. To take an account out of every group, write ``g = 0`` and ``g' = x`` and clear ``g'`` in the same way.

References
~~~~~~~~~~

A level is a group, an instrument, a side and a price. The references of an open entry are a function of its fields, as its reservation is:

* A single order refers to the level of its live term (its side and live price) and, while a replace is pending, also to the level of its pending term (the replace's price).
* A multi-leg order refers to the level of every leg that is not done.

Each term and leg refers to a level in the group ``g`` of its account in force at the issue of the unit that made it: the new order or group for the live term and the legs, and the replace for the pending term. A term or leg made while ``g = 0`` holds no reference, whatever ``g`` later becomes. When a replaced report makes the pending term live, its reference becomes the live term's.

Every applied report removes exactly the references held before it and not after it. So a replace reject removes the pending term's reference, a replaced report removes the old live term's, a full fill that completes leg ``j`` removes leg ``j``'s only, a partial fill or a cancel reject removes nothing, and a full fill, a cancel or a reject of the new order removes every reference of the entry. A dropped report removes nothing.

A level is live while at least one reference to it is held.

Level table
~~~~~~~~~~~

Each instrument has eight level slots, numbered ``k = 2 * b + s`` for slot ``s`` (0 or 1) of bank ``b`` (0 to 3). A slot holds a tag (group, side and price) and a live count, which is the number of references that the slot holds. A slot with a live count of zero is free. Every reference is held by exactly one slot. Two slots of an instrument can hold the same tag when legs of groups made them, and a level is live when any slot with its tag has a nonzero count.

When a unit is accepted, each of its terms and legs that makes a reference takes a slot of its instrument as follows:

* A new order or a replace joins the slot with its tag and a nonzero live count that has the lowest ``k``. If there is none, it claims the lowest free slot of the bank with the most free slots, the highest bank on ties.
* Leg ``j`` of a group joins the slot of bank ``j`` with its tag and a nonzero live count, the lowest such slot first, or else claims the lowest free slot of bank ``j``.

Joining adds one to the slot's live count. Claiming writes the tag and sets the live count to one. A report lowers the count of each slot by the references that it removes from it, by 0 to 2 per slot (a replace at an unchanged price joins its own level, so a full fill then removes two references from one slot). The table therefore holds up to eight live levels per instrument across all groups and both sides, and a leg finds room only in the two slots of its own bank. Single orders fill the high banks first, so the low banks, which every group uses, stay free longest.

Check
~~~~~

Let ``g`` and ``g'`` be the groups of the unit's account in force at its issue. When either is nonzero, each leg ``k`` of a new order, replace or group (a new order or replace is leg 0, at its own price) is checked in the unit's commit against the slots of its instrument as they are seen in that cycle (see Visibility):

* A buy at ``p`` crosses a live sell level at ``q <= p``, and a sell at ``p`` crosses a live buy level at ``q >= p``. A leg that crosses a live level of group ``g`` (when ``g`` is nonzero) or of group ``g'`` (when ``g'`` is nonzero) fails ``SELF_TRADE``.
* A group two of whose legs are on one instrument and opposite sides and cross each other, the buy leg's price at or above the sell leg's, fails ``SELF_TRADE``.
* When ``g`` is nonzero, a leg that finds neither a slot to join nor a free slot to claim by the rules of Level table fails ``STP_LEVELS``. With ``g = 0`` no slot is needed.

A unit fails when any of its legs fails, and ``SELF_TRADE`` takes precedence over ``STP_LEVELS``. The legs of a group do not see each other's references, because all of them are made in the group's one commit. Levels of other groups, and of an account with ``g = 0`` and ``g' = 0``, never block an order. Cancels are never checked. A replace whose target is a multi-leg order fails ``GROUP_REPLACE`` and gets no self-trade check.

Staged read
~~~~~~~~~~~

A write of ``STP_READ`` takes a snapshot of the eight slots of instrument ``STP_INDEX``, with the timing of the share read (see Share read): its write response is held until the snapshot is loaded, ``W`` lies between ``T + 5`` and ``T + 10``, and the snapshot counts every order commit with ``C <= W - 4`` and every report with ``R <= W - 21``, and no later ones. It is taken of the ``STP_INDEX`` in force when the write is accepted. Each slot returns its group, side, price and live count, and a free slot returns zero in every field. An index at or above the build's count loads zero into every slot. An ``STP_READ`` written during the initialization waits for its end, as a commit does.

Visibility
----------

.. list-table::
   :header-rows: 1

   * - Event
     - Seen by
   * - Band written by an update or re-band operation with merge cycle ``U``
     - New orders, replaces and legs with ``A >= U + 34``
   * - Plan entry written by a status or re-band operation with merge cycle ``U``
     - New orders, replaces and legs with ``A >= U + 34``
   * - Commit of an instrument record in cycle ``W``
     - Orders with ``A >= W + 3``, and market-data operations with ``U >= W + 3``
   * - Commit of a class in cycle ``W``
     - Market-data operations with ``U >= W + 3``
   * - Commit of an account record in cycle ``W`` (limits, throttle and self-trade groups)
     - Orders with ``I >= W + 3``
   * - Commit of a session record in cycle ``W``
     - Orders with ``I >= W + 3``
   * - Write of ``CTRL.KILL`` in cycle ``W``
     - Kill state from cycle ``W + 3``
   * - Execution report with merge cycle ``R`` (exposure and position)
     - Orders with ``I >= R + 16``
   * - Execution report with merge cycle ``R`` (open-order entry and leg record)
     - Orders committing after ``R + 9``, and in the same cycle (report first)
   * - Execution report with merge cycle ``R`` that closes a group (its leg record free)
     - Groups with ``C >= R + 12``
   * - Group accepted in cycle ``C`` (entry and leg record)
     - Orders committing after ``C``, and reports committing after ``C``
   * - Write of ``LEG_TIMEOUT`` in cycle ``W``
     - Timeout decisions from cycle ``W + 3``
   * - Commit of a security limits record in cycle ``W``
     - New orders, replaces and legs with ``A >= W + 3``
   * - Commit of an instrument record in cycle ``W`` (valid, tick size and security for outside fills)
     - Outside fills with ``R >= W + 3``
   * - Execution report or outside fill with merge cycle ``R`` (share releases and positions)
     - Orders with ``I >= R + 16``
   * - Order or group accepted in cycle ``C`` (level references)
     - Orders and groups committing after ``C``
   * - Execution report with merge cycle ``R`` (level references removed)
     - Orders and groups with ``I >= R + 16``

A market-data update or status is therefore seen by every order that arrives 37 or more cycles after its last beat (``U <= A_md + 3``), within the 41-cycle bound.

Registers
---------

The AXI4-Lite port has 32-bit registers at 4-byte aligned addresses. ``wstrb`` is ignored, and every write writes the whole register. The slave accepts a write address and its data in either order or in the same cycle. A write is accepted in the cycle in which the later of the two is transferred, and no further address or data is accepted until the write's response has been taken. The write response is given in the cycle after the write is accepted, except for a commit that must wait (see Reset). The cycle ``W`` of a write is the cycle before its ``bvalid`` is first asserted. A read returns data in the cycle after its address is accepted. Reads and writes proceed independently. A read in the same cycle as a write to the same register returns the value before the write.

An access to an unmapped address, a write to a read-only register and a read of a write-only register get ``SLVERR``. Reads with ``SLVERR`` return zero, and writes with ``SLVERR`` change nothing.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - ``0x0000``
     - ``ID``
     - RO
     - ``0x4D524750``
     - Block identifier
   * - ``0x0004``
     - ``VERSION``
     - RO
     - ``0x00010400``
     - Interface version
   * - ``0x0008``
     - ``BUILD``
     - RO
     - build
     - 3:0 order lanes, 7:4 report lanes, 11:8 market-data lanes
   * - ``0x000C``
     - ``INSTRUMENTS``
     - RO
     - build
     - Number of instruments
   * - ``0x0010``
     - ``ACCOUNTS``
     - RO
     - build
     - Number of accounts
   * - ``0x0014``
     - ``SESSIONS``
     - RO
     - build
     - Number of sessions
   * - ``0x0018``
     - ``LEG_RECORDS``
     - RO
     - build
     - Number of leg records
   * - ``0x001C``
     - ``SECURITIES``
     - RO
     - build
     - Number of securities
   * - ``0x0020``
     - ``CTRL``
     - RW
     - 0
     - 0 ``KILL``
   * - ``0x0024``
     - ``STATUS``
     - RO
     - 0
     - 0 ``INIT_DONE``, 1 ``KILL_ACTIVE`` (kill state), 2 ``SWEEP_BUSY`` (``r > 0``), 3 ``GROUP_OPEN`` (a group is open on some lane)
   * - ``0x0028``
     - ``LEG_TIMEOUT``
     - RW
     - ``0x00000400``
     - 15:0 leg timeout in cycles (see Timeout). Values below 4 act as 4.
   * - ``0x002C``
     - ``LEG_FREE``
     - RO
     - 0
     - 15:0 free leg records, as a group committing in the cycle of the read would count them
   * - ``0x0100``
     - ``INS_INDEX``
     - RW
     - 0
     - 15:0 instrument
   * - ``0x0104``
     - ``INS_FLAGS``
     - RW
     - 0
     - 0 ``VALID``, 1 ``RESTRICTED``, 2 ``PLAN_REQUIRED``, 7:4 ``CLASS``
   * - ``0x0108``
     - ``INS_TICK``
     - RW
     - 0
     - 15:0 tick size
   * - ``0x010C``
     - ``INS_MAX_QTY``
     - RW
     - 0
     - Maximum quantity
   * - ``0x0110``, ``0x0114``
     - ``INS_MAX_NOTIONAL_LO``, ``_HI``
     - RW
     - 0
     - Maximum notional, bits 31:0 and 62:32
   * - ``0x0118``
     - ``INS_COMMIT``
     - WO
     -
     - Any write commits the staged instrument record
   * - ``0x011C``
     - ``INS_SECURITY``
     - RW
     - 0
     - 15:0 security (see Securities)
   * - ``0x0200``
     - ``ACC_INDEX``
     - RW
     - 0
     - 15:0 account
   * - ``0x0208``, ``0x020C``
     - ``ACC_MAX_OPEN_BUY_LO``, ``_HI``
     - RW
     - 0
     - Maximum open buy, bits 31:0 and 62:32
   * - ``0x0210``, ``0x0214``
     - ``ACC_MAX_OPEN_SELL_LO``, ``_HI``
     - RW
     - 0
     - Maximum open sell
   * - ``0x0218``, ``0x021C``
     - ``ACC_MAX_LONG_LO``, ``_HI``
     - RW
     - 0
     - Maximum long
   * - ``0x0220``, ``0x0224``
     - ``ACC_MAX_SHORT_LO``, ``_HI``
     - RW
     - 0
     - Maximum short
   * - ``0x0228``
     - ``ACC_THR_INTERVAL``
     - RW
     - 0
     - Throttle interval ``T`` in ns
   * - ``0x022C``
     - ``ACC_THR_BURST``
     - RW
     - 0
     - Throttle tolerance ``B`` in ns
   * - ``0x0230``
     - ``ACC_COMMIT``
     - WO
     -
     - Any write commits the staged account record
   * - ``0x0234``
     - ``ACC_STP``
     - RW
     - 0
     - 5:0 self-trade group ``g``, 13:8 previous group ``g'`` (see Groups)
   * - ``0x0300``
     - ``CLS_INDEX``
     - RW
     - 0
     - 3:0 class
   * - ``0x0304``
     - ``CLS_K``
     - RW
     - 0
     - 3:0 ``K``
   * - ``0x0308``
     - ``CLS_FACTOR``
     - RW
     - 0
     - 11:0 ``FACTOR``, Q4.8
   * - ``0x030C``
     - ``CLS_MIN_WIDTH``
     - RW
     - 0
     - 23:0 minimum band half-width in ticks
   * - ``0x0310``
     - ``CLS_MAX_WIDTH``
     - RW
     - 0
     - 23:0 maximum band half-width in ticks
   * - ``0x0314``
     - ``CLS_COMMIT``
     - WO
     -
     - Any write commits the staged class
   * - ``0x0318``
     - ``CLS_AUC_FRACTION``
     - RW
     - 0
     - 15:0 auction fraction ``a``, Q0.16
   * - ``0x031C``
     - ``CLS_AUC_STEP``
     - RW
     - 0
     - 15:0 auction step ``s`` per extension, Q0.16
   * - ``0x0320``
     - ``CLS_AUC_MIN``
     - RW
     - 0
     - 31:0 minimum auction collar half-width ``m`` in ticks
   * - ``0x0400``
     - ``SES_INDEX``
     - RW
     - 0
     - 7:0 session
   * - ``0x0404``
     - ``SES_THR_INTERVAL``
     - RW
     - 0
     - Throttle interval ``T`` in ns
   * - ``0x0408``
     - ``SES_THR_BURST``
     - RW
     - 0
     - Throttle tolerance ``B`` in ns
   * - ``0x040C``
     - ``SES_COMMIT``
     - WO
     -
     - Any write commits the staged session record
   * - ``0x0500``
     - ``SEC_INDEX``
     - RW
     - 0
     - 15:0 security
   * - ``0x0504``
     - ``SEC_FLAGS``
     - RW
     - 0
     - 0 ``ENABLE``
   * - ``0x0508``, ``0x050C``
     - ``SEC_MAX_LONG_LO``, ``_HI``
     - RW
     - 0
     - Maximum long in shares, bits 31:0 and 62:32
   * - ``0x0510``, ``0x0514``
     - ``SEC_MAX_SHORT_LO``, ``_HI``
     - RW
     - 0
     - Maximum short in shares
   * - ``0x0518``
     - ``SEC_COMMIT``
     - WO
     -
     - Any write commits the staged security limits record
   * - ``0x051C``
     - ``SEC_READ``
     - WO
     -
     - Any write takes a snapshot of security ``SEC_INDEX`` (see Share read)
   * - ``0x0520``, ``0x0524``
     - ``SEC_POSITION_LO``, ``_HI``
     - RO
     - 0
     - Snapshot of the position, signed, bits 31:0 and 63:32
   * - ``0x0528``, ``0x052C``
     - ``SEC_OPEN_BUY_LO``, ``_HI``
     - RO
     - 0
     - Snapshot of the open buy
   * - ``0x0530``, ``0x0534``
     - ``SEC_OPEN_SELL_LO``, ``_HI``
     - RO
     - 0
     - Snapshot of the open sell
   * - ``0x0600``
     - ``STP_INDEX``
     - RW
     - 0
     - 15:0 instrument
   * - ``0x0604``
     - ``STP_READ``
     - WO
     -
     - Any write takes a snapshot of the level slots of instrument ``STP_INDEX`` (see Staged read)
   * - ``0x0610 + 8*k``
     - ``STP_PRICE_k``
     - RO
     - 0
     - Snapshot of slot ``k`` (0 to 7): price of the level
   * - ``0x0614 + 8*k``
     - ``STP_LEVEL_k``
     - RO
     - 0
     - Snapshot of slot ``k``: 18:0 live count, 29:24 group, 31 ``SELL``
   * - ``0x1000`` to ``0x13FC``
     - counters
     - RO
     - 0
     - See Counters

``STATUS`` and ``LEG_FREE`` return the state in the cycle in which the read address is accepted. The share snapshots return what the last ``SEC_READ`` loaded, and the level snapshots what the last ``STP_READ`` loaded. ``LEG_FREE`` reads 0 while ``INIT_DONE`` is clear. ``INIT_DONE`` covers the leg records, which the initialization frees, so ``LEG_FREE`` reads the build's count once ``INIT_DONE`` is set and no group has been accepted.

Bits not listed read as zero and are ignored on writes. An index at or above the build's count is accepted, and its commit changes nothing and starts no re-band sweep. The staging registers keep their values after a commit. Each commit writes its record to every copy of its table in one cycle, so an order sees either the old record or the new one, never a mix. Class records reset to zero (``K`` then takes effect as 4, and the band and the auction collar are 0 ticks wide).

Counters
~~~~~~~~

Counters are 64 bits wide, wrap to zero after 2^64 - 1 and are cleared only by reset. Counter ``i`` sits at ``0x1000 + 8*i``. A read of its low word returns bits 31:0 and loads bits 63:32 into a snapshot register, and a read at ``+4`` of any counter returns the snapshot. All counters share the one snapshot, so you must read the two words of a counter with no other counter's low word read between them. A read in the cycle of an increment returns the value before it.

.. list-table::
   :header-rows: 1

   * - Index
     - Name
     - Counts
   * - 0
     - ``ORD_ACCEPTED``
     - Messages forwarded on ``ord_out``, each leg counted
   * - 1
     - ``ORD_REJECTED``
     - Messages answered on ``rej_out``, each leg counted
   * - 2
     - ``RPT_APPLIED``
     - Execution reports applied
   * - 3
     - ``RPT_MALFORMED``
     - Execution reports dropped as malformed
   * - 4
     - ``RPT_UNKNOWN``
     - Execution reports dropped for an unknown ID
   * - 5
     - ``RPT_UNEXPECTED``
     - Execution reports dropped as unexpected
   * - 6
     - ``MD_APPLIED``
     - Market-data messages applied, statuses included (re-band operations are not counted)
   * - 7
     - ``MD_MALFORMED``
     - Market-data messages dropped as malformed, statuses included
   * - 8
     - ``GRP_ACCEPTED``
     - Groups accepted
   * - 9
     - ``GRP_REJECTED``
     - Group units rejected, counted once per group. Broken-sequence and timeout units count only in ``GRP_BROKEN``.
   * - 10
     - ``GRP_BROKEN``
     - Broken-sequence units (stray legs included) and timeout units
   * - 11
     - ``GRP_TIMEOUT``
     - Timeout units
   * - 12
     - ``OUT_APPLIED``
     - Outside fills applied
   * - 13
     - ``OUT_DROPPED``
     - Outside fills dropped because their instrument is not valid
   * - 14
     - ``ST_APPLIED``
     - Status messages applied
   * - 15
     - ``ST_MALFORMED``
     - Market-data messages dropped as malformed whose first beat has type ``0x32``
   * - ``32 + c``
     - ``REJECT_c``
     - Rejected messages with reason code ``c`` (1 to 30), each leg counted

An order outcome is counted in the cycle after its commit, a report or outside fill two cycles after its commit or, when malformed, two cycles after its ``tlast``, and a market-data message in the cycle after its merge or, when malformed, in the cycle after its ``tlast``. The outcomes of a unit and its group counter are counted together in the cycle after the unit's commit, so ``ORD_ACCEPTED``, ``ORD_REJECTED`` and ``REJECT_c`` can grow by up to four in one cycle. A report is counted once whether it names a single order or a group.

Reset
-----

``rst_n`` resets the whole block. Its deassertion is synchronized, and the block leaves reset at the second rising edge at which ``rst_n`` is seen high. A reset in mid-traffic discards partial messages, the legs held for open groups, which get no outcome, and all work in flight, drops every output ``tvalid`` at once, clears the registers and counters and starts the initialization.

The AXI4-Lite readies are low in reset and in the first cycle after the block leaves reset, and rise at the end of that cycle, so an access presented in the first cycle is taken in the second. A reset drops any AXI4-Lite access in progress, including an address or data taken without its partner and a commit waiting for the initialization, so the AXI4-Lite master must be reset with the block. The tables held in memory are then cleared by an initialization that takes at most ``instruments + 64`` cycles. Until it ends, ``STATUS.INIT_DONE`` is clear and ``ord_in_tready``, ``rpt_in_tready`` and ``md_in_tready`` are low. ``STATUS.INIT_DONE`` is set, and ``LEG_FREE`` reads the build's count, from the cycle before the stream readies rise. A commit written during the initialization waits for its end: its ``bvalid`` is held until the record has been written, and no further write is accepted before that. Its ``W`` is the cycle before the stream readies rise, and a ``SEC_READ`` or ``STP_READ`` that waited takes that cycle as its ``T``.

After the initialization, every instrument record is not valid and names security 0, every band is not valid, every account limit and throttle parameter is zero, every security limits record is zero with ``ENABLE`` clear, every open buy, open sell and position of a security is zero, every share snapshot is zero, every account's self-trade groups are zero, every level slot is free with a zero tag, every level snapshot is zero, the open-order table is empty, every leg record is free, no group is open, every volatility state is zero, and every plan state is ``UNKNOWN`` with both edges zero. A new order is then rejected until its instrument, its account and a band are set up.

Appendix: open-order hash masks
-------------------------------

``H[b][j]`` for bank ``b`` and set bit ``j``. The small build uses ``j`` from 0 to 9, the large build from 0 to 12 and the reduced build from 0 to 5.

.. list-table::
   :header-rows: 1

   * - ``j``
     - Bank 0
     - Bank 1
     - Bank 2
     - Bank 3
   * - 0
     - ``0x7B72CD6DEC4A549F``
     - ``0x33D5868FE1AE5CD1``
     - ``0x1F5CA74561A0CBB6``
     - ``0x7977C21CCF6AD539``
   * - 1
     - ``0x2554A2779A578DCE``
     - ``0x30F90AA1E9CEEB54``
     - ``0x15CABDA6CA210045``
     - ``0x4941771D86E69EB6``
   * - 2
     - ``0xA882B8D9BC86DDCC``
     - ``0x62E33E2C1CF09D5C``
     - ``0x36C17818BD618CFE``
     - ``0x33459B51F9AA130E``
   * - 3
     - ``0xE54AF6A657F9DAB0``
     - ``0xC6E9C00285E92A46``
     - ``0x53E5E04FAE6F9FC5``
     - ``0x4DDA670143B3DCDD``
   * - 4
     - ``0x57C7F47BE9CEECF1``
     - ``0xF3CFCA373F6C1C04``
     - ``0x03B71CFB878362AC``
     - ``0xE8BA815BF0A87A4D``
   * - 5
     - ``0x70850C80ECF2C677``
     - ``0x026DE4BDFBD4D741``
     - ``0xF4C8D8DE32A95861``
     - ``0x083DDAEC42AA12AA``
   * - 6
     - ``0x288810CF631403E7``
     - ``0x594429D95781C787``
     - ``0x475DD582F56C8D74``
     - ``0x973632C8EF59DEF7``
   * - 7
     - ``0x9806A42CBF45E718``
     - ``0x257B3E4469D04AC3``
     - ``0xC2AACFC147401CE9``
     - ``0x7FB85C53A5F9BC3D``
   * - 8
     - ``0x83D68661B1FBE0D2``
     - ``0x9A4FA1AA497D4277``
     - ``0xFFBFD3A681CD779A``
     - ``0x90A761AE64BB2ECD``
   * - 9
     - ``0xEFA3EA0FA8D602CC``
     - ``0xB777AF9DAA4E59B2``
     - ``0x2187FDC33003620A``
     - ``0x5D5283E473CA60CE``
   * - 10
     - ``0xA14CE96815D7F609``
     - ``0x9443F3A379D2FAF0``
     - ``0x21237D9E481A16D0``
     - ``0x2A543DF5E3E06F77``
   * - 11
     - ``0xFA0E96923565E566``
     - ``0x2743CF59018BFA71``
     - ``0x205F509B221120B3``
     - ``0x4DF3875D1D613EB2``
   * - 12
     - ``0xE4EAFDC40A04AC6E``
     - ``0x0E04AA3E7799C560``
     - ``0x931F8E00E211CB1D``
     - ``0x6D16280FB2B2B389``

The masks are arbitrary constants drawn once from a seeded generator (``scripts/gen_hash_masks.py``).
