Design review
=============

The table holds the faults found in the design before any RTL was written,
by working concrete cases through it step by step (operations meeting on the
same state, full queues, errors and resets in the middle of an event) and by
recomputing its budgets. Cases 1 to 9 were found by readers who had no part in
the design and had only the requirements and the design to go on. Every case
failed on the design as it then stood, and the RTL carries the fix. The last
column names the test or run that exercises the case.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 26

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - The instance took T0 from the first header it saw. A missing header on
       the earliest link, a soft reset released in a header window or varying
       skew moved T0 by up to 7 cycles, and the next event then collided with
       the previous one's region slots.
     - critical
     - A per-slot 60-cycle grid in the distributor. The instance takes T0
       from the distributor's event start, which carries the offset of the
       claiming header from the grid point. A header with the next id in the
       7 cycles before the window, from the link that was missing, locks the
       slot again, so a grid taken from an event whose earliest header was
       missing moves back to the earliest link at the next event (see D1).
       The first claim after a lock, when it comes after the grid point,
       locks the slot there, which moves a grid taken from a stray header
       forward.
     - ``tm_distributor`` cases a and e (random fixed offsets, earliest header
       wrong), ``event_seq`` (starts with offsets 0 to 7), ``chip_random``,
       ``chip_soft_window`` (soft reset released at grid point -1 to +8, then
       10 unflagged events and an exact SUBSTITUTED count).
   * - 2
     - A particle in the halo of two regions was sent by both, and halo
       objects could push core particles out of a region's top 16.
     - critical
     - Each stored object keeps a core bit. The sorter ranks only core
       candidates. Halo objects serve linking only.
     - ``inst_corner`` (corner at the phi wrap, sector boundary, halo jet next
       to 16 core particles), ``sorter``.
   * - 3
     - A soft reset in the middle of an instance's output window cut the event
       short on the chip ports, without TLAST or error flag.
     - critical
     - Once an event has started on a lane, the collector owns all 48 beats
       and completes it with flagged null beats and TLAST.
     - ``tm_collector`` (instance stops mid-event), ``chip_reset`` (soft
       reset with events in flight, which leave substituted),
       ``chip_soft_output`` (soft reset written at output beats -6 to 1, 23
       and 41 to 47, 48 beats per stream with TLAST on the 48th, the first
       null beat predicted to the cycle, cut events counted once in
       SUBSTITUTED).
   * - 4
     - COMMIT waited for every stage of every instance. An instance held in
       soft reset never loaded, so COMMIT never cleared and the next shadow
       write stalled the bus forever.
     - critical
     - Two active banks per instance chosen by the epoch parity each event
       carries. A commit copies the shadow into the other bank once the old
       epoch has drained. A datapath reset clears the drain, so an instance in
       reset acknowledges at once.
     - ``csr`` (commit with one instance in soft reset, ``s_apb_presetn``
       during a pending commit, shadow write held by COMMIT, access in the
       first cycle after each reset), ``inst_regs``, ``inst_config``,
       ``chip_config``, ``chip_commit_soft`` (COMMIT with one instance held
       in soft reset, at chip level).
   * - 5
     - A played-back event carried its recorded id, so the collector replaced
       it and flagged the next live event.
     - major
     - Played events keep the live grid point and id, carry the playback flag
       and have their headers checked against the recorded id.
     - ``chip_spy`` (capture, playback of one and three events, the next live
       event unflagged), ``chip_spy_reset``, ``spy``.
   * - 6
     - The rule "id equals previous plus 6" flagged the first good event after
       every reset, discard or missing event.
     - major
     - The distributor keeps an expected id and a valid bit per slot. The id
       advances by 6 at every grid point, and the first event after a lock
       loads it.
     - ``tm_distributor`` cases a, b and d, ``chip_reset`` (resync after
       ``rst_n`` inside a window).
   * - 7
     - The vertex was framed as a three-word link, and z of the primary vertex
       had no storage per event.
     - major
     - One vertex word per event with its own CRC-8 and the low id bits. The
       event context holds z for every event in flight.
     - ``vtx_rx`` and ``inst_errors`` (missing, repeated, late, corrupt,
       wrong id), ``pf_front`` (vertex tags at every eta bin and cut edge,
       valid bit clear), ``inst_random``, ``accuracy_low`` and
       ``accuracy_high`` (every event with its own vertex, one in sixteen with
       the valid bit clear, every track's tag compared with the
       double-precision model).
   * - 8
     - Stages of 20 cycles with one input copy could not hold the linker's
       fill, and the pile-up engine's lane count was open.
     - major
     - Each stage takes a region every 20 cycles and has its own latency and
       output register, and the weight engine has 24 lanes. The schedule is a
       fixed sum in ``brm_defs.vh``.
     - ``linker``, ``pu_weight``, ``inst_random``, and ``make synth`` (slack
       of ``brm_linker`` and ``brm_pu_weight`` in Timing and layout,
       section Synthesis).
   * - 9
     - The region's event completed at the last marker pop, so an object
       selected in the same cycle could reach the store after its bank had
       been handed on.
     - minor
     - Completion is the later of the last marker pop and the last bundle
       sent to the store.
     - Bound checker ``brm_trunc_store_chk`` and ``regionizer``.
   * - 10
     - After a reset released in a window, a slot could lock to a late link's
       header. The earliest link then fell before the grid point in every
       event, so the slot lost its events and relocked to the same wrong
       header.
     - critical
     - A slot locks only to a header that follows at least 8 cycles without
       any header naming it, counted from the reset or unlock.
     - ``tm_distributor`` case b (reset three cycles into a window, links at
       offsets 0 and 5), ``chip_reset``.
   * - 11
     - One pT format with an LSB of 0.25 GeV rounds a weighted neutral of
       2.25 GeV and weight 0.6 to 1.25 or 1.50 GeV, missing the 3 % target
       whatever the weight.
     - major
     - Weighted pT has its own format, 20 bits with an LSB of 1/256 GeV, from
       the weight stage to the output word.
     - ``sorter``, ``inst_random`` (format), ``accuracy_low`` and
       ``accuracy_high`` (the accuracy target).
   * - 12
     - A stage that copied its configuration at its first new-epoch event
       changed tables under the previous event's last region while that
       region was still in the stage.
     - major
     - Configuration is never copied into a bank that an event in flight can
       read. Every stage selects the bank by the epoch parity that travels
       with its data.
     - ``inst_regs`` (drain), ``inst_config`` and ``chip_config`` (commits
       during traffic, every event checked against the configuration of its
       epoch, the copy cycle predicted exactly and placed on an event's start
       at the instance or the cycle before it).
   * - 13
     - One corrupt event id in a header reloaded the expected id, so the next
       healthy event was flagged too, and the first event left under the
       corrupt id.
     - major
     - The expected id is kept on a mismatch and reloaded only when the next
       event continues from the mismatching id. The event leaves with the
       expected id.
     - ``tm_distributor`` cases c and d, ``chip_errors``.
   * - 14
     - A wrong slot field in the earliest header made the lane's event either
       disappear or start, depending on which rule won.
     - major
     - A lane is claimed by any header that names a slot inside that slot's
       window. The stray header is discarded and the instance flags the event,
       so it leaves at the fixed latency.
     - ``tm_distributor`` case e.
   * - 15
     - A datapath reset loaded the active configuration from a half-written
       shadow, so one instance ran an uncommitted table.
     - major
     - The active banks survive ``rst_n``, ``s_apb_presetn`` and soft reset.
       They load only on COMMIT, or the defaults while both resets are
       asserted.
     - ``csr``, ``inst_regs``, ``inst_reset`` (``presetn`` alone and all
       resets together).

Distributor lock rules
----------------------

The lock rules of the distributor were changed after its RTL was written.
Each case below failed on the rules as they then stood, and the RTL carries
the fix.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 26

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D1
     - A slot locks one cycle late after ``rst_n`` on an event without its
       earliest header. The next event's earliest header, 59 cycles after
       that lock, locks the slot early, but its grid point lies under 60
       cycles after the last start, so the event is steered without a start
       and a clean event is lost.
     - critical
     - The early lock always starts its event, and its start carries the
       advance. The instance accepts it by the advance, and the newest late
       event gives way. It loads no region and starts no output, which would
       come under 60 cycles before the new event's. The collector moves the
       late events it still holds back onto the grid and sends them as
       substituted flagged null events, so each leaves at its grid point +
       300, and the events from the early lock on leave whole. The instance's
       beats of a moved event are expected, so they count no order error. The
       early header must also come from a link that is missing from the
       slot's record (D6).
     - ``chip_tm_relock``, ``chip_tm_relock_marker``, ``chip_tm_late_lock``
       and ``chip_tm_late_lock_marker`` (after ``rst_n`` and after one or
       two unlocks), ``chip_tm_late_lock_two`` (two late events, and a late
       claim right after an early lock), ``tm_distributor`` (late and early
       locks with advance 1 to 7, the earliest link back on another lane,
       copies from a link of the last frame), ``event_seq`` (every advance,
       runs of one to four late events), ``tm_collector`` (early locks after
       one to four late events, instance beats of moved events inside and
       past the 7 cycles after the moved beat 0)
   * - D2
     - Two events in a row without their earliest header are both claimed
       one cycle late. The second of them locks the grid one cycle later, the
       next clean event then locks it back before its window under 60 cycles
       after the last start, and that event is lost.
     - critical
     - Late claims never move the grid, whatever came before. Only the first
       claim after a lock on a lone header, when late, locks the slot again
       (D5).
     - ``chip_tm_two_missing`` (two and three events in a row),
       ``tm_distributor`` (late claims in a row on two lanes)
   * - D3
     - A stray header word with TLAST low on a lane that carries no event
       opens a packet and starts the lane's frame, which hides the link's
       next header for up to 31 cycles. The next event of the link is then
       claimed late on another link and leaves flagged.
     - major
     - A header that is discarded as a time-multiplex error opens no packet
       and starts no frame. The lane takes its packets and frame back in the
       cycle after, so the link's next word with the marker is a header.
     - ``chip_tm_stray_header`` (strays at grid point + 40, + 55 and + 59),
       ``tm_distributor`` (strays on the idle lane of the slot and on other
       lanes)
   * - D4
     - A slot that ran five or more events on a late grid has sent the
       oldest of them when the early lock comes. Moving the next one back
       puts its beat 0 under 60 cycles after one already sent on the output
       lane, where the object lane needs 60.
     - major
     - The collector starts an event only 60 or more cycles after the last
       beat 0 of its lane. The event due sooner leaves no beat, its instance
       beats are dropped without an order error, and it counts once in
       SUBSTITUTED. The events already sent keep the late grid and leave
       flagged, and the three newest leave as in D1.
     - ``chip_tm_late_lock_long`` (five events on a late grid),
       ``tm_collector`` (runs of five to eight events, two lanes skipping in
       one cycle)
   * - D5
     - A slot locks on event 200's earliest header. Event 206 lacks that
       header and is the first claim after the lock, one cycle late, so it
       locks the slot again and moves the grid and the event window a cycle
       later. The slot then holds the lane into the cycle in which another
       slot's clean event starts on it 32 cycles after event 206's grid
       point, and that event is lost. When events 206 to 230 all lack the
       header, they leave a cycle late and the next early lock substitutes
       or drops them.
     - critical
     - Only a lock that has seen a single link leaves the slot fresh. Every
       object link sends a header, so a lock on a real event sees several
       links and a later late claim keeps the grid. A lone stray header
       still leaves the slot fresh, and the next event's late claim locks
       the grid back to the events' earliest link. The slot also records the
       count at which each link first came since the lock, and a header at
       another count, which only a stray grid gives, makes the next late
       claim lock again, so a stray followed by an event on its own lane is
       corrected too.
     - ``chip_tm_late_claim`` (another slot's event 32 cycles after the
       late claim, and five late claims after a lock),
       ``chip_tm_late_lock_two`` (a late claim right after an early lock),
       ``tm_distributor`` (late claims after a lock on a whole event and
       after an early lock, relocks after lone stray headers)
   * - D6
     - A lane that has carried nothing since ``rst_n`` sends a copy of slot
       2's next header 5 cycles before its grid point. The link is new to
       that lane's last frame, so the copy locks the slot early. The instance
       lets the newest event give way, the collector moves four clean events
       onto the early grid, the headers at the old grid point are discarded
       as a second lane, and five clean events are lost.
     - critical
     - Each slot records the links that sent it a header since its last
       lock, on any lane. An early lock needs a link missing from that
       record, which only a slot that locked on an event without its
       earliest header sees, and then every event since the lock lacked
       that link and was flagged. A copy of a header that came on time is a
       time-multiplex error on every lane.
     - ``chip_tm_stray_copy``, ``tm_distributor`` (copies on an idle lane
       and on a lane the slot left)
   * - D7
     - Link 7 sends a copy of slot 2's next header in the last cycle of
       another slot's event window on its lane, and again in the next cycle.
       The lane's record of its last frame is written a cycle after the
       header, so the second copy is judged against the record before the
       first and locks the slot early, and four clean events are
       substituted early.
     - major
     - The record is kept per slot and written from the registered header
       masks that the slots judge, so a header judged in one cycle is in the
       record for the next cycle's test. A header that names the slot on a
       lane that carries another slot's event never enters the record.
     - ``chip_tm_copy_after``, ``tm_distributor`` (a copy at the end of
       another slot's window and in the cycle after it)

Jet finder
----------

The jet finder was reviewed in the same way before its RTL was written, by
working back-to-back events, event spacings, the fallback budget and a
commit next to a soft reset through the lane schedule. Each case failed on
the plan as it then stood, and the RTL carries the fix.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 26

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - J1
     - With back-to-back events of 14 or more seeds each, the cone steps of
       event E+1 wrote their seeds over a shared seed table while the sum of
       E still read seeds by index, and the sum of E+1 cleared the
       accumulators before the last jets of E were read out. An event lives
       about 190 cycles in a lane, so three are in flight at once.
     - medium
     - The 16 seeds travel with the event from the cone unit to the sum and
       the output unit, the sums are copied in parallel to the output unit,
       and every stage keeps its own copy of the event id, flags, JET_SEED
       and JET_CONE.
     - ``object_lane`` part ``random`` (3,000 consecutive events at 60-cycle
       spacing, every jet word checked against the model, and at least 300
       events with 16 seeds, each at another candidate than the same step of
       an event with 16 seeds 60 cycles before).
   * - J2
     - The fallback of two cone units at six cycles per step needs 96 cone
       cycles, 48 sum cycles and 16 output cycles after the last candidate
       beat at grid point + 300, which ends at about grid point + 470, past
       a bound of 460 cycles.
     - medium
     - The bound is 480 cycles from the grid point to the last jet beat, and
       the fallback doubles the sum to 12 candidates per cycle. Three cycles
       per step close at 2.5 ns, so the fallback is not built and the last
       jet beat leaves at grid point + 440.
     - ``make synth`` (slack of ``brm_jet_cone``), and every ``chip_*`` test,
       which checks the jet latency of every event.
   * - J3
     - A capture bank exchanged with the cone bank at each event boundary
       started the sum of event E only when the capture of E+1 ended. The
       jets of E were late after a relock at 61-cycle spacing, 60 cycles
       late when the grid point of E+1 had no event, and never sent for the
       last event before a pause.
     - low
     - Two banks alternate by event. Each holds one event from its capture
       through the cone steps to the sum feed, and the sum starts at a fixed
       cycle after the event's first beat. A bank is captured into again at
       least 120 cycles later, so shift-in and shift-out share one shift.
     - ``object_lane`` part ``spacing`` (random spacing of 60 to 200 cycles, one
       event alone after a pause, a 61-cycle gap), with the latency of every
       jet event checked.
   * - J4
     - A soft reset that ends a drain early lets a second COMMIT rewrite the
       bank of the older epoch's parity, and an event of the older epoch that
       the reset cuts short at its first beat then sends its real beat 0 one
       cycle later. The jet lane would apply the newer JET_SEED and JET_CONE
       to its six real candidates.
     - low
     - An event with the error flag on any candidate beat, which includes
       every cut-short event, gives 16 null jets with its flags.
     - ``chip_jet`` (COMMIT pending on a drain and a soft reset that cuts an
       event short at its first beat, whose jets are null and flagged).

Tau builder
-----------

The tau builder was reviewed before its RTL was written, by working
back-to-back events, the frozen window of the capture bank, the fallback
budget and the isolation test at its largest sums through the object lane
schedule. Each case failed on the plan as it then stood, and the RTL carries
the fix.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 26

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T1
     - With the tau beats placed beside the last jet beats (``J + 180`` to
       ``J + 187``), the output unit held the records of event N-1 until
       ``J + 127``, while the records of event N were complete at about
       ``J + 104`` and event N+1 wrote its step 0 record at about
       ``J + 118``. Either record 0 of N was overwritten or beats 1 to 7 of
       N-1 carried the taus of N.
     - medium
     - The 8 records are copied in parallel to the output unit at
       ``J + 108``, a fixed cycle after the last step, and the 8 beats leave
       from ``J + 110`` to ``J + 117``, before the next event's copy. The last
       tau beat leaves at grid point + 370.
     - ``object_lane`` part ``random`` (3,000 or more consecutive events at
       60-cycle spacing, with 8 seeds placed differently from the event
       before, every tau word checked against the model), and the record
       hand-off assertions of ``brm_tau_sum_chk``.
   * - T2
     - The fallback of 288 tau lanes at three cycles per step has the same
       feedback loop (seed, distances, tests, free update, heads, maximum) in
       half the cycles, so it fails whenever six cycles fail, and its
       288-input trees take the tau units to about 300,000 cells.
     - medium
     - The fallback spreads the step's stages over the spare sixth cycle and
       keeps 144 lanes.
     - ``make synth`` (slack of ``brm_tau_cone`` and ``brm_tau_sum``).
   * - T3
     - With tau pT held to 21 bits for an 8 by 21-bit multiply, three prongs
       of 4095.75 GeV and a 2343.75 GeV muon in the isolation cone are
       isolated by the exact rule (153.6 million against 201.3 million) and
       not isolated on the held pT (134.2 million).
     - low
     - The isolation test runs on the full 29-bit sums with one 8 by 29-bit
       multiply, and only the pT field of the word saturates.
     - ``object_lane`` part ``corner`` (three prongs at the largest pT with
       a muon in the isolation cone at TAU_ISO_REL 64), and the ``tau_sumout``
       unit test.
