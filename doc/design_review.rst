Design review
=============

The architecture was reviewed before design work against the requirements and the plan alone. Concrete cases were worked through the plan, and only faults shown by a failing case were recorded. A second reading of the plan produced six more cases. The table keeps every finding, its fix and the test or run that covers it. Tests named ``tb_*`` are unit testbenches in ``dv/unit``, and the others are top-level tests in ``dv/tb``, which run on the small build and again on the large build as ``NAME_large``. All of them run in ``make test``.

Findings
--------

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - An open-order table sharded by lane, 4,096 sets of 4 ways per shard under one hash, finds 14% of sets full at 32,768 open orders, never reaches 65,536, and overflows when one lane carries 20,000 orders.
     - high
     - One pooled table of four banks, each with its own XOR-matrix hash and 4-way sets (131,072 slots large, 16,384 small), insert into the candidate set with the most free ways.
     - ``tb_mrg_oid`` (fill to 8,192 random IDs with no ``TABLE_FULL``, 17 IDs colliding in every bank), ``table_full_random`` (``TABLE_FULL`` and its recovery in scored random traffic), ``same_id_large`` (colliding IDs from four lanes at once)
   * - 2
     - Account limits and reserved totals shared one row and one write port, as did instrument fields and band, and throttle parameters and arrival times. A limit commit at full rate stalls, steals an order's write or writes back a stale row.
     - high
     - Every table has one writer. Configuration tables are written only from the register block, datapath tables only by their stream.
     - ``cfg_commits`` (commits every few hundred cycles under random traffic, scored), ``exposure`` (limit lowered in mid-stream)
   * - 3
     - Every order read its account in all four per-shard report tables each cycle, leaving a report's read-modify-write no read slot.
     - high
     - Reports merge into one stream, and the report-side totals are one table in two copies written together.
     - ``random`` (full-rate reports, every release and position scored), ``tb_mrg_expo``
   * - 4
     - Runt pacing counted from the runt's first beat, so an order ending in cycle 3 and a one-beat runt in cycle 4 on every lane put eight outcomes into two cycles.
     - high
     - A beat carrying ``tlast`` is accepted only four or more cycles after the lane's previous ``tlast`` transfer, with an assertion on the spacing.
     - ``malformed`` (runts right after full messages, latency checked on every outcome)
   * - 5
     - A fill's position change needs the tick size, but the entry held none and the report path has no instrument read, so a tick-size change would unbalance releases.
     - medium
     - The entry records account and tick size at insert.
     - ``tick_change`` (tick-size change with open orders, then fills and cancels, scored)
   * - 6
     - The commit at issue + 4 came before the notional was ready, which put the notional subtraction inside the one-cycle loop.
     - low
     - The price-times-quantity product starts at beat 1 and the commit is at issue + 9.
     - Fixed-latency check in every top-level test, the layout of the reduced build, which meets the clock at both corners (``make pnr-layout``), and the full large build, which meets it by the synthesis estimate (``make synth``).
   * - 7
     - A replace reserved its new terms in full, so a risk-reducing replace under a lowered limit was rejected.
     - medium
     - While a replace is pending the entry reserves ``max(Ql, Qp) * max(ul, up)``, and a replace reserves only the increase. A report applied to the target between the replace's lookup and its commit makes the replace ``BUSY``, so its amount is always exact.
     - ``exposure`` (risk-reducing replace accepted, increasing one rejected), ``busy`` (a fill in the replace's window), ``tb_mrg_oid``
   * - 8
     - After a class's maximum width was cut from 200 to 20 ticks, a quiet instrument kept its 200-tick band.
     - medium
     - A class or instrument commit starts a re-band sweep over every instrument in idle market-data cycles, with a stated completion bound.
     - ``sweep`` (width cut with no market data, orders outside the new band rejected after the bound)
   * - 9
     - The commit loop compared a reserved total kept modulo 2^64 against a limit term, so after the totals wrap an order that takes exposure to 60u against a limit of 50u is accepted.
     - medium
     - The stages before the loop form exact headroom, and the loop compares forwarded headroom against the amount.
     - ``tb_mrg_expo`` (reserve and release past 2^64)
   * - 10
     - A replace naming another instrument or account passed the collar on the other instrument's band and charged the other account, leaving both accounts' totals wrong.
     - high
     - The entry records the instrument. A replace whose side, account or instrument differs from the target's is rejected with ``MISMATCH``.
     - ``reasons`` (``MISMATCH`` for each field)
   * - 11
     - A fill racing a pending replace took the account past its long limit, because the pending terms kept their full quantity and only the larger of the two products was reserved.
     - high
     - Fills reduce the open quantity of both terms, and while a replace is pending the entry reserves the larger quantity at the larger unit notional.
     - ``exposure`` (the case worked through with a fill before the replaced report)
   * - 12
     - The re-band sweep opened a band around price zero for an instrument that had no trade or quote yet.
     - medium
     - The volatility state keeps a reference-valid flag, and a band is written not valid until the first trade or quote.
     - ``sweep``, ``tb_mrg_vol_band``
   * - 13
     - Lowering ``K`` during warm-up required a conversion with ``1/n`` inside the single-cycle loop.
     - medium
     - The warm-up exponent is recorded at the first tick change and used until warm-up ends, so the conversion is always a shift.
     - ``tb_mrg_vol_band`` (``K`` changed during warm-up)
   * - 14
     - A table commit that waited for initialization returned its write response at once, so the next staging writes could mix into it or its record was lost.
     - medium
     - The write response of a commit is held until its record is written, and no other write is accepted meanwhile.
     - ``reset`` (commits written during initialization)
   * - 15
     - The exposure compare rejected the risk-reducing replaces that a lowered limit is meant to let through.
     - medium
     - A replace that does not increase the entry's reservation passes every exposure check.
     - ``exposure``, ``tb_mrg_expo``

Registered ports
----------------

The change that drives every ready at the ports from a register was reviewed in the same way, against the requirements and the plan of the change alone. The order lanes closed with no finding, including runts on every lane at once, a runt straight after a full message, two runts in a row and the serializer wait bound with held beats. The findings were all on the register port and on how the specification states the egress credit.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 16
     - ``awready``, ``wready`` and ``arready`` were reset high, so a master that raises ``awvalid`` and ``wvalid`` while ``rst_n`` is low, or right after it rises, sees both transfers taken while the logic behind them is still in reset, and never gets a response.
     - high
     - The readies reset low and rise at the end of the first cycle after the block leaves reset.
     - ``reset`` (an access presented in the first cycle after reset is taken in the second), and the reset check of every top-level test, which fails on any AXI4-Lite ready high while ``rst_n`` is low
   * - 17
     - The design description made ``arready`` fall while a write response was outstanding, where the specification lets reads and writes proceed independently, so a read during a held ``bvalid`` would differ between the two.
     - medium
     - The description was corrected. ``arready`` depends on the read side alone, as specified.
     - The register-port assertions of ``mrg_cfg`` in every top-level test (``arready`` equals its registered next value, which depends on ``rvalid`` alone)
   * - 18
     - A reset that falls after a write address is taken but before its data leaves the data to be paired with the next address, so a master that survives the reset writes the wrong register.
     - low
     - The specification states that a reset drops any register access in progress and that the AXI4-Lite master must be reset with the block.
     - No test: the testbench resets its AXI4-Lite master with the block, as the rule requires
   * - 19
     - The specification did not give the egress buffer depth, the span in which a message counts as in flight or the credit threshold, so the cycle at which ``ord_in_tready`` falls under output backpressure could not be predicted from it.
     - low
     - The specification states all three.
     - ``backpressure`` checks that no outcome is lost or reordered under output backpressure. The exact cycle at which ``ord_in_tready`` falls is not scored (see the known issues).

Multi-leg orders
----------------

The design of multi-leg orders was reviewed in the same way, against the requirements and the whole plan with its multi-leg part, working cases through the groups as they meet the rest of the block. The fixes are in the interface specification and the design description. The tests named here are top-level tests that run on both builds.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 20
     - Holding ``tready`` low for ``4(n - 1)`` cycles after a group's last leg does not keep the next arrival at ``A + 4n``. A two-leg group at 0 and 4 is rejected, and a one-beat runt with ``tlast`` in cycle 9 is due out in 29 while leg 1's reject takes 28 to 31. A late leg just after a timeout gets no hold at all, and two lanes timing out at once push the serializer wait to 4.
     - high
     - The lane's hold is widened to ``Ap + 4k``, with ``k`` the outcomes of its previous unit. The lane keeps ``ord_in_tready`` low before a fourth beat until the hold ends, so a four-beat message's ``tlast`` is taken in its arrival cycle, and only a runt's ``tlast`` is taken early and held. A timeout expiry is an arrival, and a ``tlast`` in the expiry cycle takes precedence.
     - ``legs_pacing`` (runts and short messages right after groups, broken sequences and timeouts on every lane at once, pass latency checked on every outcome), ``legs_next_latency`` (a four-beat order right after groups of two to four legs, a broken sequence and timeouts, each leaving 20 cycles after its ``tlast`` transfer at the port), cover point ``cp_legs_pacing``
   * - 21
     - A fill released its quantity times the unit notional. Partial fills of 80 and 30 on a buy leg of 100 released 110u, and a full fill of 30 after 60 left 10u reserved after the group closed.
     - medium
     - A fill releases the change in the leg's reservation, with remainder ``max(Qj - q, 0)``, and a full fill releases the whole remainder. A fill for a leg index of ``n`` or more is unexpected.
     - ``legs_release`` (overfills, short full fills and fills on done legs, scored), ``legs_release_limits`` (every release probed at the limits it leaves), and the exposure property of the formal proof with group entries, cover point ``cp_legs_release``
   * - 22
     - The leg timeout ran while the gate itself held ``ord_in_tready`` low for egress credit, so a well-formed three-leg group sent under output backpressure timed out.
     - medium
     - The timeout counts only cycles in which the lane holds ``tready`` high.
     - ``legs_timeout_backpressure`` (``ord_out_tready`` held low long enough to drop ``ord_in_tready`` between legs, and timeouts at the threshold), ``legs_timeout_paused`` (the expiry counted from the ready cycles at the port), cover point ``cp_legs_timeout_backpressure``
   * - 23
     - A group took one throttle token for ``n`` messages, so with one order per microsecond configured, one four-leg group per microsecond put 4,000 messages per millisecond on the session.
     - medium
     - A group takes ``n`` tokens: it conforms when ``TAT + (n - 1)T <= t + B`` and sets ``TAT = max(TAT, t) + nT``, with ``nT`` formed before the loop.
     - ``legs_throttle`` (session and account buckets at their limit with groups of two to four legs among single orders), cover point ``cp_legs_throttle``
   * - 24
     - One prefetched free-list head cannot serve groups that commit in consecutive cycles, because the read that refills it follows the previous pop. Four lanes completing groups in one cycle would share a record or see an empty list that is not empty.
     - low
     - The free list is read ahead into a queue of two registers with one read in flight, and the commit tests the head's valid bit.
     - ``legs_free_list`` (four lanes completing groups in one cycle, and a record freed just before a group commits with the list otherwise empty, ``GROUP_FULL`` scored), cover point ``cp_legs_free_list`` (large build)

The review found no fault in a group and single orders on one account in the same cycle, two groups with one ID on two lanes, reports before a group's commit, a fill racing a group cancel, a reset in mid-group, a kill at any leg's arrival, output backpressure during a release, the egress credit with both outputs ready, the 200,000-order run and the dependent leg-record read, which fits before the report commit at ``R + 9``.

Positions across venues
-----------------------

The design of share limits per security and outside fills was reviewed in the same way, against the requirements and the whole plan with its part on positions, working cases through the share tables as they meet single orders, replaces, groups and reports. The fixes are in the interface specification and the design description. The tests named here are top-level tests, which run on the small build and, where they end in ``_large`` or are listed so, on the large build.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 25
     - A fill released ``min(q, Ql)`` shares. A buy of 100 is replaced to 500 (500 reserved), and a partial fill of 200 merged before the replaced report leaves ``Ql = 0`` and ``Qp = 300``, so the rule releases 100 where the reservation fell by 200 and 100 shares stay reserved for good. A full fill that closes an order with a replace down pending (100, replace to 50, fill 30, full fill 20) leaks 50.
     - high
     - Every applied report releases the share reservation before it minus the one after it, with ``max(Ql, Qp)`` while a replace is pending and zero once the order closes, as for the currency release.
     - ``pos_review`` and ``pos_review_large`` (both cases, snapshots scored), ``pos_random`` and ``pos_random_large`` (fills sent in the cycle of a replaced report, on another report lane on the large build, scored), ``tb_mrg_exec_amt`` (both cases on the share releases of the report amounts)
   * - 26
     - An instrument moved from security S1 to S2 while a buy of 1,000 was open on S1. A replace to 1,500 read S2 at its arrival and reserved 500 on S2, while the order's later fills and close released 1,500 on S1, so S1's open buy wrapped and S2 kept 500 for good.
     - high
     - A replace whose arrival security differs from the security its target recorded fails ``MISMATCH``, so the share tables are always read with the entry's own security. An order opened before a remap can be cancelled and filled but not replaced.
     - ``pos_review`` (remap with an order open, replace rejected with ``MISMATCH``, cancel and fills released on the old security, totals read back), ``tb_mrg_oid`` (security compare against entries committed in flight)
   * - 27
     - An outside fill on an instrument that is in range but not valid was called malformed, which needs the instrument table before the merge. A full fill on another lane in the same cycle then merged a cycle later in the design than in a model that follows the text, and an order that needed that release at ``R + 16`` differed at the ports.
     - medium
     - Malformed covers only what the message shows. An outside fill on an instrument that is not valid keeps its merge slot and is dropped and counted at its commit. The specification states that the report copy sees the instrument commits with ``W <= R - 3``.
     - ``pos_review_large`` (an outside fill on a not valid instrument beside a fill on another report lane in the same cycle, and an order that needs the release at exactly ``R + 16``)
   * - 28
     - A replace aimed at a group was checked for shares with a delta of ``Qp`` against the group entry's zero quantity, so ``POSITION_LONG`` could fail beside ``GROUP_REPLACE``, and new codes ranked before ``TABLE_FULL`` broke the rule that the lowest code wins.
     - medium
     - ``POSITION_LONG`` (24) and ``POSITION_SHORT`` (25) rank last, and a replace whose target is a group gets no share check.
     - ``pos_review`` (a replace of a group on a security at its long limit gets ``GROUP_REPLACE``, and orders failing a share limit together with each other reason, reasons and counters scored)
   * - 29
     - A staged share read reached the leg-3 read port a cycle or more after the trigger's write response. With four four-leg groups issued in a row, the snapshot was ready about seven cycles after the write, so a read right after the response returned the old snapshot.
     - medium
     - The write response of ``SEC_READ`` is held until the snapshot registers are loaded, and the specification bounds it and states the commits and reports that the snapshot counts.
     - ``pos_review_large`` (``SEC_READ`` right after the response while four lanes send four-leg groups, snapshot scored at its ``W``), ``tb_mrg_pos`` (snapshot cycle and contents)

The review found no fault in one write per table per cycle with the reserved and released tables split by leg index.

Checked with no finding
-----------------------

The review found margin on market-data visibility (about 30 to 33 cycles against 41), the pass latency (about 18 cycles against 24), the square root at two iterations per stage, the single-add volatility loops and the 48-bit variance and 24-bit root widths.

Limit-up and limit-down plan
----------------------------

The architecture of the plan bands was reviewed in the same way before its design work, against the requirements and the plan alone. Five findings were fixed in the plan.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 30
     - The first plan skipped the volatility band in ``AUCTION``. With the band at [990, 1010] and an auction at ``P = 1000`` with a 10% collar, a buy at 1050 was accepted, which broke the ``PRICE_BAND`` rule and the band proof.
     - medium
     - The volatility band is checked in every state. The band proof gains the plan edges and ``HALTED``.
     - ``luld_band`` (an order inside the collar and outside the band in ``AUCTION`` fails ``PRICE_BAND``), ``make formal`` (``band.prove``, which also proves that no order passes its lane check beyond the plan edges or in ``HALTED``)
   * - 31
     - A reset set every state to ``NONE``, and the feed sends a status only on a change. An instrument halted or in an auction before the reset accepted a buy at 1150 after the first quote, minutes before its next status.
     - medium
     - The initialization leaves every state ``UNKNOWN``. With the instrument's ``PLAN_REQUIRED`` flag, ``UNKNOWN`` rejects with ``HALTED`` until the first status, and the specification asks the feed handler to send every status again after initialization.
     - ``luld_reset`` (a reset in mid-traffic with instruments halted and in an auction, orders before and after the first status, flag set and clear)
   * - 32
     - Clearing the last-trade flag once at ``AUCTION`` let a late print during the auction set it again, so the reopening print 200 ticks away entered the variance and held the band at its maximum width for about 300 updates.
     - medium
     - A gap flag in the volatility state is set by ``AUCTION`` and ``HALTED`` and cleared by ``CONTINUOUS`` and ``NONE``. While it is set, trades move the last and reference prices and leave the last-trade flag clear.
     - ``luld_gap`` (late prints on both market-data lanes, a status and a trade in one cycle, the reopening print, bands scored by the model), ``tb_mrg_vol_band``, ``vol_numpy`` (sigma within 1% or one tick of double precision after every reopening)
   * - 33
     - Edges computed as ``P * c`` truncated differed from the published plan bands. ``P = 1019`` with 5% gave [969, 1069] against the published [968, 1070], so a buy at the published high was rejected.
     - medium
     - In ``CONTINUOUS`` the status carries the published edges and the gate takes them as they are. Only the auction collar is computed, rounded to the nearest tick.
     - ``luld_edges`` (orders at each published edge and one tick beyond, the case above, collars rounded at exactly one half), ``tb_mrg_luld``
   * - 34
     - The stage that clamps the collar and forms the edges put a 32-bit compare before the 32-bit add and subtract, about 2.6 ns against 2.56 ns.
     - low
     - ``P - m`` and ``P + m`` are formed beside the product, and the compare runs beside ``P - r`` and ``P + r``, so the last stage is one carry chain and a select.
     - ``make synth`` (the plan path in the timing report)

   * - 35
     - Single orders claimed the lowest bank first while leg ``j`` may use bank ``j`` only. An account with a buy at 50 and a sell at 52 on one instrument, bank 0 full, sent a pair whose leg 0 buys that instrument at 51, and the group failed ``STP_LEVELS`` with six of eight slots free.
     - high
     - Single orders and replaces join a live slot with their tag in any bank, or else claim in the bank with the most free slots, the highest bank on ties. The specification states the capacity per instrument and per leg bank.
     - ``stp_levels`` (the ninth level rejected, a level freed by a cancel and claimed again, leg 0 still finding room after single orders fill six slots, a leg whose own bank is full while others have room), ``tb_mrg_stp``
   * - 36
     - A quantity-only replace at an unchanged price joined its own level (count 2), and a full fill before the replaced report removed one reference per slot, so the slot kept a count of 1 for good and blocked every crossing sell of the group at that price.
     - medium
     - A report removes an amount of 0 to 2 per slot, forwarded by amount through the report-half read-modify-write.
     - ``stp_same_price`` (a replace at an unchanged price, then a full fill and a cancel before the replaced report, the slot freed and claimed again), ``tb_mrg_oid``, ``tb_mrg_stp`` (a removal of 2)
   * - 37
     - Removing every reference at a full fill, cancel or reject removed leg 1's level at a full fill of leg 0 while leg 1 still rested, and removed a single order's levels at a cancel reject while the order was live. A sell of the group at leg 1's price then passed.
     - medium
     - References are a function of the entry's fields (live term, pending term while a replace is pending, legs not done), and every report removes those held before it and not after it.
     - ``stp_removal`` (a cancel reject then a crossing order, a fill of one leg with a crossing order on the other leg's level), ``tb_mrg_oid``
   * - 38
     - Moving an account from group 1 to 2 while its buy at 50 rested let its own sell at 50 pass, checked against group 2 only. Moving from 0 to 1 and then replacing made the replaced report remove a reference that the old term never held.
     - medium
     - The account record holds a previous group, checked beside the current one until software clears it. Each term and leg records whether it holds a reference.
     - ``stp_move`` (an account moved to another group and to group 0 with orders open, its own crossing order rejected, the previous group then cleared, and an account moved from group 0 into a group followed by a replace and its replaced report), ``tb_mrg_oid``

The review found these to hold: visibility of a plan entry at ``A >= U + 34``, within 41 cycles of the status's last beat, the status table without forwarding, one write per table per cycle, the gap flag forwarded through the volatility pipeline in consecutive cycles and from two lanes in one cycle, the sweep bound and no market-data backpressure, the fraction and product stages, the pass latency of 20 with reason codes up to 28, and the memory figures.

The review of self-trade prevention (rows 35 to 38) found these to hold: a replace that names another instrument already fails ``MISMATCH``, because the entry records the instrument, the memory figures (about 30 Mbit of order halves and 12.5 Mbit of report halves in the large build, 4.8 Mbit in the small) and the count widths (19 bits large, 16 small), one write per bank copy per cycle for commits and reports, the claim rule under the visibility rule of reports, four lanes and back-to-back commits on one instrument with both outcomes of the previous commit prepared, the loop depth with an OR and a select, the pass latency of 20, and kill, table full, groups rejected by another check and a replace reject after a fill.
