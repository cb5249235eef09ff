Merenguix-PTR design
====================

The gate is a single-clock pipeline at 390.625 MHz (2.56 ns). A lane carries a 32-byte message as four 64-bit beats, so it delivers at most one message every four cycles, and four order lanes together give one order per cycle. Work that touches one message runs per lane. Work on shared state runs in one serialized stream per source (orders, reports, market data). Every read-modify-write loop closes in one cycle, and hazards inside a pipeline are resolved by forwarding, never by a stall.

.. code-block:: text

   ord_in[i] -> mrg_ord_rx -> mrg_ref replica i -> mrg_collar ---+
                                                                 |
                         +---------------------------------------+
                         v
                      mrg_dec serializer (one order per cycle)
                         |  issue I
                         +--> mrg_oid   order port  --+
                         +--> mrg_thr                 +--> commit C = I + 9 (accept = AND of all checks)
                         +--> mrg_expo  order side  --+
                         |
                      mrg_dec release (pad to fixed latency) -> ord_out[i] / rej_out[i]

   rpt_in[j] -> mrg_exec deframe -> merge R -> mrg_oid report port -> mrg_exec amounts -> mrg_expo report side

   md_in[m]  -> mrg_vol deframe -> merge U -> state read-modify-write -> variance -> mrg_band -> mrg_ref bands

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
   * - ``mrg_cfg``
     - shared
     - AXI4-Lite registers, staged commits, counters, status

A small library sits beside them in ``rtl/lib``: the RAM wrapper (one read and one write port, mapped onto the ASAP7 register-file macros above 4,096 bits), its two-read form, a FIFO, the reset synchronizer and the reciprocal ROM.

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
     - Outcome, account, side, recorded tick, entry terms before and after the commit in ``R + 9``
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

Each unit that holds a table in memory clears it after reset and raises its ``init_done_o``. The top level ANDs these into one ``init_done``, which releases the stream ``tready`` signals and the commits that ``mrg_cfg`` holds back.
