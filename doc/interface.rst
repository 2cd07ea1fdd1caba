Broome-PFC interface
====================

The chip top ``brm_top`` takes six input lanes of 21 links, sends six output
lanes of six candidate streams, one jet stream and one tau stream each, and is
configured over APB4. Inside it,
instance ``i`` (a ``brm_instance``) serves time-multiplex slot ``i`` and sends
on output lane ``i``, and the instance-level testbench drives one instance
through its own ports. What is seen at these ports, together with the rules in
section Algorithms of the Broome-PFC specification, is enough to write a
bit-exact model of the block.

Conventions
-----------

Every port is synchronous to ``clk`` (400 MHz) and sampled on its rising edge.
Every reset is synchronous and active low. Bit 0 is the least significant bit.
Signed fields are two's complement. Eta and phi share an LSB of pi/720 (in
radians for phi). pT uses an LSB of 0.25 GeV, z0 an LSB of 0.05 cm.

Chip ports
----------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - Clock
   * - ``rst_n``
     - in
     - 1
     - Datapath reset of the distributor, the collector and every instance
   * - ``s_apb_presetn``
     - in
     - 1
     - APB and shadow configuration reset
   * - ``s_axis_link_tdata``
     - in
     - 6 x 21 x 64
     - Input lanes, lane ``l`` link ``k`` at bits ``[(21*l+k)*64 +: 64]``
   * - ``s_axis_link_tvalid``
     - in
     - 6 x 21
     - Bit ``21*l+k``
   * - ``s_axis_link_tlast``
     - in
     - 6 x 21
     - Bit ``21*l+k``
   * - ``s_axis_link_tready``
     - out
     - 6 x 21
     - High whenever ``rst_n`` is high
   * - ``m_axis_cand_tdata``
     - out
     - 6 x 6 x 64
     - Output lane ``s`` stream ``p`` at ``[(6*s+p)*64 +: 64]``
   * - ``m_axis_cand_tvalid``
     - out
     - 6 x 6
     - Bit ``6*s+p``
   * - ``m_axis_cand_tlast``
     - out
     - 6 x 6
     - Bit ``6*s+p``
   * - ``m_axis_cand_tuser``
     - out
     - 6 x 6 x 48
     - Event id and flags, ``[(6*s+p)*48 +: 48]``
   * - ``m_axis_jet_tdata``
     - out
     - 6 x 64
     - Jet stream of output lane ``s`` at ``[64*s +: 64]``
   * - ``m_axis_jet_tvalid``, ``m_axis_jet_tlast``
     - out
     - 6
     - Bit ``s``
   * - ``m_axis_jet_tuser``
     - out
     - 6 x 48
     - Event id and jet flags, ``[48*s +: 48]``
   * - ``m_axis_tau_tdata``
     - out
     - 6 x 64
     - Tau stream of output lane ``s`` at ``[64*s +: 64]``
   * - ``m_axis_tau_tvalid``, ``m_axis_tau_tlast``
     - out
     - 6
     - Bit ``s``
   * - ``m_axis_tau_tuser``
     - out
     - 6 x 48
     - Event id and tau flags, ``[48*s +: 48]``
   * - ``s_apb_paddr``
     - in
     - 16
     - Byte address
   * - ``s_apb_psel``, ``s_apb_penable``, ``s_apb_pwrite``
     - in
     - 1
     - APB4 control
   * - ``s_apb_pwdata``
     - in
     - 32
     -
   * - ``s_apb_pstrb``
     - in
     - 4
     - Byte strobes. A write with any strobe low writes only the enabled bytes.
   * - ``s_apb_pprot``
     - in
     - 3
     - Accepted and ignored
   * - ``s_apb_prdata``
     - out
     - 32
     - Zero while PREADY is low
   * - ``s_apb_pready``
     - out
     - 1
     - High for one cycle per transfer, after at least one wait state (see
       APB transfers)
   * - ``s_apb_pslverr``
     - out
     - 1
     - Valid with PREADY, zero while it is low
   * - ``irq``
     - out
     - 1
     - Level, high while ``IRQ_STATUS & IRQ_MASK`` is non-zero

Links 0 to 11 of a lane are track links, 12 to 17 calorimeter links, 18 and 19
muon links and 20 the vertex link. The same numbering is used inside an
instance, where it also forms the upper half of the tie-break key.

Object link packets
-------------------

Every object link carries exactly one packet per event: a header, then zero or
more objects, then a trailer. TLAST is set on the trailer and on no other beat
of the packet. TVALID may drop between beats.

A packet holds at most 20 objects on a track or calorimeter link (links 0 to
17) and at most 8 on a muon link (links 18 and 19). A packet with more objects
is a framing error (TUSER bit 34) and its event leaves as null words.

Header word:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 63:56
     - Marker, ``0xA5``
   * - 55:51
     - Reserved, sent as zero, ignored
   * - 50:48
     - Time-multiplex slot, 0 to 5
   * - 47:32
     - Reserved, sent as zero, ignored
   * - 31:0
     - Event id

Object word. The lower 47 bits are common to all object types:

.. list-table::
   :header-rows: 1

   * - Bits
     - Track
     - Calorimeter cluster
     - Muon
   * - 13:0
     - pT
     - pT (transverse energy)
     - pT
   * - 24:14
     - eta, signed
     - eta, signed
     - eta, signed
   * - 35:25
     - phi, signed, -720 to 719
     - phi
     - phi
   * - 45:36
     - z0, signed
     - bit 36: EM flag, 45:37 zero
     - z0, signed
   * - 46
     - charge, 1 for negative
     - zero
     - charge, 1 for negative
   * - 63:47
     - reserved, sent as zero, ignored
     - reserved
     - reserved

A phi value outside -720 to 719 is taken modulo 1440, so 720 is -720.

Trailer word:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 63:56
     - Marker, ``0x5A``
   * - 55:32
     - Reserved, zero, ignored
   * - 31:0
     - CRC-32

The CRC-32 uses the polynomial ``0x04C11DB7``, starts from ``0xFFFFFFFF``, is not
reflected and has no final XOR. It covers the header word and every object word
of the packet in order, each word fed from bit 63 down to bit 0. For one bit
``b`` the update is ``c = {c[30:0], 1'b0} ^ ((c[31] ^ b) ? 0x04C11DB7 : 0)``.

Vertex word
-----------

The vertex link carries exactly one word per event, with TLAST set.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 9:0
     - Primary-vertex z0, signed
   * - 10
     - Vertex valid
   * - 15:11
     - Reserved, zero
   * - 23:16
     - Event id, bits 7:0
   * - 55:24
     - Reserved, zero
   * - 63:56
     - CRC-8 over bits 55:0

The CRC-8 uses polynomial ``0x07``, starts from zero, is not reflected and has no
final XOR, fed from bit 55 down to bit 0.

Link timing
-----------

Each slot ``s`` (0 to 5) sends its events on a 60-cycle grid. The grid point is
the cycle of the earliest header of the event. Every link has a fixed latency,
so link ``k`` of the lane always delivers its header at the same offset from the
grid point, between 0 and 7, and link ``k`` has the same offset on every lane. The grid points of one slot are 60 cycles apart,
and an event whose earliest header is missing keeps its grid point. The
event's words, trailers and vertex word included, all arrive within cycles 0
to 31 of the grid point. A word of a lane that lies outside every event window
is discarded and counted.

Every object header of an event carries the same event id and the slot ``s``.
Event ids of one slot increase by 6 from one grid point to the next.

Output streams
--------------

Output lane ``s`` carries the events of slot ``s``. Each event leaves as 48
consecutive beats on every one of the lane's six streams, with TLAST on the
48th beat. The 48th beat leaves exactly 300 cycles after the grid point of the
event at the input ports. The exceptions are some events around a lock of their
slot on a header other than the earliest one, which leave up to 7 cycles late
or early or leave no beat (see Event ids and the distributor). TVALID is high
on these beats only. The six streams of a lane are beat-aligned. The output
streams have no TREADY, so the receiver must take every beat.

Stream ``p`` carries phi sector ``p``. Beats 0 to 15 are eta band 0 (eta below
-184), beats 16 to 31 band 1, beats 32 to 47 band 2. Within a region the
candidates come in descending weighted pT, ties by lower candidate index, and
the remaining beats of the region are null words.

Candidate word:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 19:0
     - Weighted pT, LSB 1/256 GeV
   * - 30:20
     - eta, signed
   * - 41:31
     - phi, signed
   * - 44:42
     - Type: 1 charged hadron, 2 electron, 3 muon, 4 neutral hadron, 5 photon
   * - 45
     - Charge, 1 for negative, zero for neutrals
   * - 55:46
     - z0 for types 1 to 3, weight for types 4 and 5 (LSB 1/512, 512 is 1.0)
   * - 63:56
     - Zero

A null word is all zero. A candidate whose weighted pT is zero is not sent.

TUSER is the same on all 48 beats of an event and on all six streams, except
in an event that the collector cuts short (see Collector checks):

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 31:0
     - Event id
   * - 32
     - Error, the OR of bits 33 to 38. An event that the instance flags has
       null words on all 48 beats of every stream.
   * - 33
     - CRC-32 error on an object link
   * - 34
     - Framing error on an object link
   * - 35
     - Event id or slot mismatch in a header
   * - 36
     - Vertex word missing, repeated, late, corrupt or with a wrong id
   * - 37
     - Regionizer overrun
   * - 38
     - Substituted, the collector sent a null word in place of the
       instance's
   * - 39
     - Truncated, a region held more objects of one type than its cap
   * - 40
     - Playback, the spy memory replaced the event's input (see Spy memory)
   * - 41
     - Configuration epoch parity of the event
   * - 47:42
     - Zero

Jet streams
-----------

Every output lane ``s`` has a jet stream that carries 16 seeded-cone jets per
event, found on the 288 candidates of the lane's six streams as they leave
the output ports. The jets of an event depend only on those 288 words, the
flags in their TUSER and the jet configuration of the event's epoch. The
algorithm is given in section Jet finder of the Broome-PFC specification.

Each event leaves as 16 consecutive beats with TLAST on the 16th. Jet beat 0
leaves 425 cycles after the grid point of the event at the input ports and beat
15 leaves 440 cycles after it, the same for every event, flagged, substituted
and cut-short events included, with the exceptions of Output streams. TVALID is
high on these beats only, TDATA and TUSER are zero while it is low, and there
is no TREADY. Jets leave in the order they were found, and the beats after the
last jet found are null words. Output events of a lane are at least 60 cycles
apart, so jet events never overlap.

Jet word:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 15:0
     - Jet pT, LSB 0.25 GeV, 65535 when saturated
   * - 26:16
     - Jet axis eta, signed, -1024 or 1023 when saturated
   * - 37:27
     - Jet axis phi, signed, -720 to 719
   * - 46:38
     - Number of constituents, 1 to 288
   * - 47
     - Saturated, the pT or the eta field was clamped
   * - 63:48
     - Zero

A null jet is an all-zero word. A jet that was found is never all zero,
because it has at least one constituent.

Jet TUSER is the same on all 16 beats of an event:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 31:0
     - Event id, as on candidate beat 0 of stream 0
   * - 41:32
     - OR of candidate TUSER bits 41:32 over every beat of every stream of
       the event
   * - 42
     - Jet overflow, a candidate at or above JET_SEED was left unused after
       the 16th jet
   * - 47:43
     - Zero

An event whose candidate beats carry bit 32 on any beat of any stream sends
16 null jets, with bit 42 clear. This covers every event that the instance
flags and every event that the collector substitutes or cuts short, so the
jets of such an event never depend on which of its words were real.

The jet configuration of an event is JET_SEED and JET_CONE of the instance's
active configuration bank of the event's epoch parity, TUSER bit 41 of its
candidate beat 0, read in the cycle in which that beat leaves. Every event
therefore uses the jet configuration of its own epoch, as its candidates use
the rest of it. A bank is rewritten at the earliest 304 cycles after the copy
into the other bank, when every event of its epoch has sent its beat 0. The
one exception is a drain that a soft reset ends early, and the event of the
older epoch that the reset cuts short at its first beat then carries bit 32.

The object lanes belong to the chip ``rst_n``, in the same cycles as the
collector (see Reset timing). Jets of an event whose candidate beat 0 left
before the reset are lost, and the first jets after it are those of the first
event whose candidate beat 0 leaves after the release. An instance soft reset
does not touch the object lane, which goes on with the null events that the
collector sends in place of the instance's.

Tau streams
-----------

Every output lane ``s`` also has a tau stream that carries 8 hadronic taus
per event, built on the same 288 candidates as the jets. The taus of an event
depend only on those 288 words, the flags in their TUSER and the tau
configuration of the event's epoch. The algorithm is given in section Tau
builder of the Broome-PFC specification.

Each event leaves as 8 consecutive beats with TLAST on the 8th. Tau beat 0
leaves 363 cycles after the grid point of the event at the input ports and beat
7 leaves 370 cycles after it, the same for every event, flagged, substituted
and cut-short events included, with the exceptions of Output streams. TVALID is
high on these beats only, TDATA and TUSER are zero while it is low, and there
is no TREADY. Taus leave in the order they were found, and the beats after the
last tau found are null words. Output events of a lane are at least 60 cycles
apart, so tau events never overlap. Note that the tau beats of an event leave
before its jet beats (from ``G + 425``).

Tau word:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 15:0
     - Tau pT, the sum of prong and strip pT, LSB 0.25 GeV, 65535 when
       saturated
   * - 26:16
     - Tau eta, the seed's eta, signed
   * - 37:27
     - Tau phi, the seed's phi, signed
   * - 40:38
     - Decay mode: 0 other, 1 one prong, 2 one prong with neutral pions,
       3 two prongs, 4 three prongs, 5 three prongs with neutral pions
   * - 44:41
     - Number of prongs, 15 when there are 15 or more
   * - 48:45
     - Sum of the prong charges, signed, clamped to -8 to 7
   * - 61:49
     - Isolation sum, LSB 0.25 GeV, 8191 when larger
   * - 62
     - Isolated
   * - 63
     - Saturated, the pT field was clamped

A null tau is an all-zero word. A tau that was found is never all zero,
because it has at least one prong.

Tau TUSER is the same on all 8 beats of an event:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 31:0
     - Event id, as on candidate beat 0 of stream 0
   * - 41:32
     - OR of candidate TUSER bits 41:32 over every beat of every stream of
       the event
   * - 42
     - Tau overflow, a free charged candidate at or above TAU_SEED was left
       after the 8th tau
   * - 47:43
     - Zero

An event whose candidate beats carry bit 32 on any beat of any stream sends 8
null taus, with bit 42 clear, exactly as for jets.

The tau configuration of an event is TAU_SEED, TAU_CONE, TAU_STRIP and
TAU_ISO_REL of the instance's active configuration bank of the event's epoch
parity, read in the cycle in which its candidate beat 0 leaves, by the same
rule as the jet configuration. ``rst_n`` and an instance soft reset act on
the tau stream as they do on the jet stream: taus of an event whose candidate
beat 0 left before ``rst_n`` are lost, the first taus after it are those of
the first event whose candidate beat 0 leaves after the release, and a soft
reset leaves the tau stream running on the collector's null events.

Event ids and the distributor
-----------------------------

The distributor looks for headers on the object links (0 to 19) of every
lane. A beat is a header when its marker is ``0xA5`` and its link is outside a
packet, whatever its other bits hold. A header opens a packet on its link when
its lane carries an event in that cycle, or claims or locks a slot in it. The
packet ends with its TLAST beat or with the lane's frame, whichever comes
first. A lane's frame starts at the first header that opens a packet while no
frame runs and lasts 32 cycles, from that header's cycle to its cycle + 31, so
every packet of an event has ended 32 cycles after the event's first header.
A header inside a running frame does not start a new one. ``rst_n`` ends every
packet and frame. Inside a packet a word with the marker is an object and is
never taken for a header.

A header on a lane that carries no event and that neither claims nor locks a
slot in its cycle is a time-multiplex error. It is discarded and counted in
DISCARDED, and it opens no packet and starts no frame, so the link's next word
with the marker is a header again, even in the very next cycle. A beat outside
a packet that is not a header opens nothing. This covers a stray word without
the marker, a beat after a trailer and the rest of a packet cut short by
``rst_n`` or by its frame. Such beats go to the instance when their lane
carries an event and are otherwise discarded and counted in DISCARDED.

For example, take a lane whose link 3 sends the header of an event in cycle
``C`` and objects after it but no trailer. Link 3's packet ends after cycle
``C + 31``, and the link's next header, in cycle ``C + 40``, is found. The event
of cycle ``C`` is flagged by its instance for framing, and the event of cycle
``C + 40`` is not.

After ``rst_n`` every slot is unlocked. A slot locks to a header that names it
once the slot has gone at least 8 cycles without a header naming it, counted
from the reset or from its unlock, and at least 60 cycles have passed since its
last event start. The header's cycle becomes the slot's grid point and its id
the slot's expected id, and the event starts with offset 0.

The grid points of a locked slot follow each other every 60 cycles. The first
lane that shows a header naming the slot within the header window (grid point
to grid point + 7) claims the slot and carries the event, and the event starts
with the offset of that header from the grid point. An event whose earliest
header is missing is therefore claimed 1 to 7 cycles late and keeps its grid
point. Late claims do not move the grid, however many come in a row, except
where the slot's record below makes a late claim lock the slot again. A locked slot whose header window holds no
header naming the slot issues no start, and its output lane sends nothing for
that grid point.

At every grid point the expected id advances by 6, and the event leaves with
the expected id. A header whose id differs from the expected id flags the event
(bit 35). The expected id is kept. Only the header that claims the slot
takes part in the reload, the lowest-numbered link's where several claim in
one cycle. When its id differs from the expected id, the expected id is
reloaded from it once the claiming header of the next grid point continues
from it (that id + 6). That event still leaves with the old expected id and
is flagged, and the one after it is not.

For every slot the distributor records which object links (0 to 19) have sent
it a header since its last lock, and for each the count from the grid point at
which its first header came, when that lay in a header window. A header counts
when it names the slot and its lane carries the slot's event in that cycle or
claims or locks the slot in it. Each lock starts the record again from the
headers of its own cycle, at count 0. Headers discarded as time-multiplex
errors never enter the record, and neither do headers that name the slot on a
lane carrying another slot's event.

A lock whose event shows a header from one link only leaves the slot fresh.
The slot stops being fresh when a second link enters the record or at its next
claim. When the first claim of a fresh slot comes late, at offset 1 to 7, the
slot locks again there. The header's cycle becomes the grid point and its id
the expected id, so the id is not flagged, and the event starts with offset 0.
A grid taken from a lone stray header thus returns to the events' earliest link
at the next event. A lock on a real event sees several links, because every
object link sends a header, so the slot is not fresh after it, and a later
event without its earliest header is claimed late on the grid as above.

A late claim also locks the slot again when the record shows that the grid
does not fit the events' links. That is the case when any of the claiming
headers comes from a link recorded at another count, or when, since the
slot's last lock or last claim at offset 0, a header of the slot's events has
come in their event window (counts 0 to 31) from a link recorded at another
count. A header past the header window always differs from the recorded
count, and a link whose first header came past the header window has no
count and never differs. A claim at offset 0 clears the sign, whatever the
headers of its own cycle show. Every link keeps its offset, so this happens
only after a lock on a stray header or after a second header from one link
inside an event window. For example, an event of the slot that
comes on the stray's lane 1 to 7 cycles after the stray joins the stray's
event, so its headers enter the record and the slot is not fresh. The link of
the stray then shows a header at another count, in that event when the stray
had TLAST high and in the next one otherwise, and the first late claim after
it locks the slot again. An event claimed late before that leaves 1 to 7
cycles early.

A locked slot also locks early, in the 7 cycles before its header window (grid
point + 53 to grid point + 59), to a header that meets all of these:

- It names the slot and carries the id of its next grid point (expected id +
  6).
- Its lane carries no event.
- Its link has sent the slot no header since the slot's last lock, so it is
  missing from the record.

Any other header in those 7 cycles is a time-multiplex error. Only a slot that
locked on an event without its earliest header can see that header come back
before its window, and that link has then been missing from every event since
the lock. A copy of a header that came on time with an earlier event of the
slot is refused, on any lane, because its link is in the record. The header
may come on any lane, because a slot can take its events on different lanes
in turn. At the early lock the header's cycle becomes the grid point and its
id the expected id, its lane carries the event, and the event always starts,
with offset 0. The start carries the advance, 60 less the cycles from the old
grid point to the header (1 to 7), which is how far the grid moved. Every
other start has advance 0. Where several links of a lane name the slot in one
cycle, the slot takes the id of the lowest-numbered one, and it is enough that
one of them is missing from the record.

An early lock ends a late grid. The slot had locked on an event whose earliest
header was missing, and the events it started since then lie the advance ``a``
later than their own grid points, the newest of them under 60 cycles before
the new event. The instance lets the new event in by its advance and makes the
newest event give way (see Instance ports). The collector moves the events
that it still holds back onto the grid and sends a flagged null event for each
(see Collector checks). Their earliest header was missing, so they were
flagged in any case. The new event and those after it leave whole. For a slot
that ran one to four events on the late grid, each of them leaves as a
substituted flagged null event with beat 47 at its grid point + 300. For five
or more, all but the four newest keep the late grid and leave flagged with
beat 47 at grid point + 300 + ``a``, the oldest of the four newest leaves no
beat and counts once in SUBSTITUTED, and the other three leave at their grid
points + 300 as before. The collector moves an event only as far as it must,
so where the late grid has a grid point without an event, the events before
that gap keep the late grid and leave flagged ``a`` cycles late.

A stray header can still lock a slot early when its link has been missing from
every event since the slot's last lock. Every one of those events then lacked
a link's packet and was flagged, so the events that move and give way were
flagged in any case. The event of the early lock has only the stray word,
because the headers at the old grid point find the slot claimed and are
discarded, so it leaves flagged ``a`` cycles early. The lock saw one link, so
the slot is fresh, and the next event, claimed late, locks the slot back to
its earliest link. When the copy comes on the lane of the event at the old
grid point, that event's headers join the early lock's event instead and the
slot is not fresh. The missing link then sends nothing to contradict the
record, so the grid stays ``a`` cycles early until that link sends a header
again, and the events, which lack that link and are flagged, leave ``a``
cycles early.

When several lanes could lock or claim a slot in one cycle, the lower-numbered
lane wins. A second lane that names a slot already claimed in its window
carries no event, so its headers are time-multiplex errors and its words are
discarded. A lane whose headers name two slots that it could claim in one
cycle asks only the lower-numbered slot. Headers of other slots on a lane that
carries an event go to the instance, which flags the event.

Time-multiplex errors count once per lane, and those on the same lane in the 7
cycles after a counted one add nothing. A slot whose windows stay empty while
such headers name it outside its header window at three consecutive grid
points unlocks.

The examples below use lanes 0, 1 and 2, whose link 3 delivers its header at
offset 0 and links ``k`` = 0 to 2 and 4 to 19 at offset ``1 + (k mod 4)``, with
the vertex word at offset 6. Slot 2 runs on lane 0 unless stated, its events
have ids 200, 206, 212 and so on, and ``C`` is the grid point of event 200.

In the first example, slot 2 locks late. After ``rst_n`` and at least 8 quiet
cycles, event 200 comes without link 3's header, either with no packet on link
3 or with a header word of marker ``0xA4``, which is discarded and counted in
DISCARDED because the lane carries no event yet. Slot 2 locks in cycle
``C + 1`` on the headers at offset 1 and starts event 200 with offset 0. Link
3's header of event 206 comes in cycle ``C + 60``, 59 cycles after that grid
point, and link 3 is missing from the record. The slot locks early there and
starts event 206 with advance 1. The instance accepts the start, since 59 + 1
reaches 60, and its event 200 gives way, so the instance sends nothing for it.
The collector moves event 200 one cycle earlier and sends it as a substituted
flagged null event, beat 0 in cycle ``C + 253`` and beat 47 in cycle
``C + 300``. It adds 1 to SUBSTITUTED, nothing to ORDER_ERRORS and nothing to
FLAGGED of instance 2. Event 206 and the events after it leave whole, event
``200 + 6j`` with beat 47 in cycle ``C + 60j + 300``. The same holds after an
unlock. If link 3 is also missing from event 206, the slot claims it in cycle
``C + 61`` with offset 0 on its late grid, and link 3's header of event 212 in
cycle ``C + 120`` locks the slot early with advance 1. Event 206 then gives
way, and events 200 and 206 both leave as substituted flagged null events at
their grid points + 300.

In the second example, events without their earliest header follow a lock on
a whole event. Slot 2 locks in cycle ``C`` on link 3's header of event 200,
and the headers at offsets 1 to 4 put the other 19 links in the record.
Events 206 to 230 come without link 3, so each is claimed one cycle after its
grid point with offset 1 and keeps its grid point, and each leaves as 48
flagged beats with its id, beat 47 in cycle ``C + 60j + 300``. Event 236 comes
whole and leaves whole. Slot 2 holds lane 0 for event 206 from cycle
``C + 61`` to ``C + 91``, so an event of another slot on lane 0 at grid point
``C + 92`` is claimed there and leaves whole. The same holds when the lock on
event 200 is an early lock or a lock after an unlock, and when events 212 and
218 lack link 3 on a grid that has run since earlier events.

In the third example, slot 2 is locked on grid point ``C`` with whole events
every 60 cycles. Link 3 sends the stray word ``0xA502_0000_0000_00C8`` (a
header naming slot 2 with id 200) with TLAST low in cycle ``C + 40`` or
``C + 55``. It is a time-multiplex error and counted in DISCARDED. It opens no
packet, so link 3's header of event 206 in cycle ``C + 60`` claims the slot
with offset 0, and event 206 leaves whole and unflagged with id 206 (``0xCE``).

In the fourth example, copies of slot 2's next header come before the window.
Slot 2 is locked on grid point ``C`` with whole events on lane 0. In cycle
``C + 295`` link 3 of lane 1, which has carried nothing since ``rst_n``, sends
the word ``0xA502_0000_0000_00E6`` (slot 2, id 230) with TLAST high. Link 3 is
in the record, so the word is a time-multiplex error, discarded and counted,
and events 200 to 230 all leave whole at their grid points + 300. Likewise,
when slot 1's event on lane 1 has its window end in cycle ``C + 235`` and link
7 of lane 1 sends ``0xA502_0000_0000_00E0`` (slot 2, id 224) in that cycle and
again in cycle ``C + 236``, the first word goes to instance 1 with slot 1's
event and the second is a time-multiplex error, because link 7 is in slot 2's
record. Slot 2's events leave whole.

Resets
------

.. list-table::
   :header-rows: 1

   * - Reset
     - Effect
   * - ``rst_n``
     - Distributor, collector, object lanes and every instance datapath, counter
       and soft reset bit. Output TVALID of the candidate, jet and tau streams is
       low from the first clock edge at which it is sampled low, so an event
       in its output window is cut short, and jets in flight are lost. Every
       slot unlocks. Events in flight are lost without output. TREADY is low while
       it is asserted. Shadow and active configuration keep their values.
   * - ``s_apb_presetn``
     - APB slave, shadow configuration, IRQ mask and status. A transfer in
       progress is dropped (see APB transfers). A pending COMMIT is
       abandoned. SOFT_RESET clears, which releases every instance held in
       soft reset. Active configuration keeps its values. While both resets
       are asserted together the active configuration loads the defaults.
   * - Soft reset of instance ``i``
     - That instance's datapath and counters. Its active configuration is
       kept. Its events in flight are substituted or cut short as given in
       Events around a soft reset below.

An APB access to an instance register while that instance is in soft reset,
or while ``rst_n`` is asserted, completes with PSLVERR and has no effect. The
same holds for the chip counters, SOFT_RESET and CNT_CLEAR while ``rst_n`` is
asserted, because they belong to the datapath reset. A transfer that is
waiting for an instance when ``rst_n`` is asserted completes with PSLVERR as
well. Configuration registers stay accessible during ``rst_n``.

Reset timing
~~~~~~~~~~~~

A block is in reset in a cycle when its flops take their reset values at the
end of that cycle. For a reset that is low at a port in cycles ``X`` to
``Y - 1`` and high again from cycle ``Y``, the blocks are in reset in these
cycles:

.. list-table::
   :header-rows: 1

   * - Reset at the port
     - Block
     - In reset
   * - Chip ``rst_n``
     - Distributor, collector, object lanes, chip counters, SOFT_RESET and
       CNT_CLEAR
     - ``X`` to ``Y - 1``
   * - Chip ``rst_n``
     - Every instance datapath and its counters
     - ``X + 1`` to ``Y``
   * - Chip ``s_apb_presetn``
     - APB slave, shadow configuration, IRQ mask and status, commit state,
       SOFT_RESET
     - ``X`` to ``Y - 1``
   * - Chip ``rst_n`` and ``s_apb_presetn`` together
     - Active configuration, which loads the defaults, and the epoch parity
     - Every cycle in which both are low
   * - SOFT_RESET bit ``i`` set by an access phase beginning in ``A`` and
       cleared by one beginning in ``B`` (or by ``s_apb_presetn`` low from
       ``B``)
     - Instance ``i`` datapath and counters
     - ``A + 2`` to ``B + 1``
   * - Instance ``rst_n``
     - The instance datapath and its counters
     - ``X + 1`` to ``Y``
   * - Instance ``presetn``
     - Shadow registers, commit state and the answer of the instance registers
     - ``X`` to ``Y - 1``
   * - Instance ``cfg_rst_n``
     - Active configuration, which loads the defaults, and the epoch parity
     - ``X`` to ``Y - 1``

The chip top passes ``rst_n`` to each instance without a register, with the
instance's SOFT_RESET bit removed, and every unit of the instance registers
its own copy of it. That is why an instance follows its ``rst_n`` port one
cycle late. For example, with the chip ``rst_n`` low in cycles 100 to 109,
the distributor accepts words again from cycle 110 and every instance runs
from cycle 111, well before a word from cycle 110 reaches it three cycles
later.

At the instance ports an event start, a link beat or an access to the spy
sent in cycles ``X`` to ``Y`` leaves nothing behind, and the first cycle after
the reset that takes one is ``Y + 1``. The output streams and
``m_flagged_event`` are low from cycle ``X + 2`` until the next event leaves.

Configuration registers answer throughout the reset. The spy answers no access
sent in cycles ``X + 1`` to ``Y``, so a master of the instance bus must not
wait for one, and in the chip the CSR ends such a transfer with PSLVERR.
``presetn`` also
resets the answer of the instance registers, so a strobe sent while it is low
gets no ``m_reg_ready``. In the chip ``cfg_rst_n`` is low only while ``rst_n``
is low, so no event runs across a configuration reset, and what an event in
flight sees when ``cfg_rst_n`` alone is low is not defined.

Events around a soft reset
~~~~~~~~~~~~~~~~~~~~~~~~~~

Let the SOFT_RESET write that sets bit ``i`` begin its access phase in cycle
``A``, and the write that clears it (or ``s_apb_presetn`` low) begin in cycle
``B``, as in Reset timing. The collector keeps the lane's output going the
whole time. For an event with grid point ``G``, the output beats leave in
cycles ``G + 253`` to ``G + 300`` at the output ports, and the start reaches
the instance in cycle ``G + n + 3``, where ``n`` is the offset of the header
that claimed it (0 unless the lane's earliest header is missing). These cycles
decide which of three ways the event leaves:

.. list-table::
   :header-rows: 1

   * - Event
     - Output
     - SUBSTITUTED
   * - Beat 47 leaves before cycle ``A + 5``, or ``G + n >= B - 1``
     - Delivered as usual
     - Not counted
   * - Beat 0 leaves before cycle ``A + 5`` and beat 47 at or after it
     - Cut short. Beats before cycle ``A + 5`` carry the instance's words and
       TUSER. The rest are null words whose TUSER adds bits 32 and 38, with
       TLAST on beat 47.
     - Counted once
   * - ``G + n < B - 1`` and beat 0 leaves at or after cycle ``A + 5``
     - Substituted: 48 null beats on every stream, TUSER with the event id
       and bits 32 and 38
     - Counted once

For example, with ``A = 1000`` an event whose beat 0 leaves in cycle 1002 is
cut short from beat 3 on, and the next event of the lane is substituted if the
instance is still held. With ``B = 2000`` the event with grid point 1999 is
delivered, and every earlier event whose beat 0 is due at cycle 1005 or later
is substituted.

These outcomes follow from the collector checks below, because a held instance
sends nothing. An event that ``rst_n`` cuts short is not counted, because the
counter is reset with it.

Collector checks
----------------

The collector compares every beat that an instance sends with the event that
is due on its lane, on each of the six streams. A beat leaves the output ports
two cycles after it appears at the instance ports. Beat 0 decides for the
whole event, and from beat 1 on each stream is judged on its own:

.. list-table::
   :header-rows: 1

   * - Beat
     - Instance stream shows
     - Output
   * - 0
     - TVALID with the scheduled id on all six streams
     - Forwarded on every stream
   * - 0
     - Anything else
     - Substituted: 48 null beats on every stream, TUSER with the scheduled
       id and bits 32 and 38 only
   * - 1 to 47, stream forwarded so far
     - TVALID with the scheduled id
     - Forwarded
   * - 1 to 47, stream forwarded so far
     - TVALID low, or TVALID with another id
     - Cut short from this beat on (below)
   * - 1 to 47, stream already cut
     - Anything
     - Null word, as for the beat that cut it

A stream cut at beat ``b`` sends null words on beats ``b`` to 47. Their TUSER
holds the scheduled id and the flags of the stream's own beat ``b - 1``, plus
bits 32 and 38. The other streams of the event carry on as before, each
forwarded until it fails on its own. TVALID and TLAST keep the schedule
whatever the instance sends, with 48 beats per event on every stream and
TLAST on beat 47, and the instance's TLAST is ignored.

SUBSTITUTED counts an event once, at its first null beat on any stream, so
every event that does not leave whole is counted, whether it is substituted
from beat 0, cut short or left without a beat (below). ORDER_ERRORS counts in
three cases, with the exceptions for moved events given below:

- At beat 0, when at least one stream is valid but not all six show the
  scheduled id.
- At the first beat of an event from beat 1 on at which a stream that is still
  forwarded is valid with another id. This counts once per event, however
  many streams or beats show a wrong id.
- When a stream of the lane becomes valid after a cycle in which no stream of
  the lane was valid, in any cycle but that of a beat 0. The first cycle
  after ``rst_n`` counts as valid here, because the instances leave reset a
  cycle after the collector. The beat that an instance sends in that cycle
  after a one-cycle ``rst_n`` belongs to an event in flight and is no order
  error.

A stream that stops is not an order error, because a reset of the instance
stops it the same way. For example, an instance that starts its output one
cycle late leaves a substituted event, counted in SUBSTITUTED at beat 0 and in
ORDER_ERRORS one cycle later. For another, take an event with the scheduled id
``X``, whose stream 3 shows ``X`` on beats 0 to 16 and ``Y`` on beat 17. Streams
0 to 2, 4 and 5 are forwarded whole. Stream 3 is forwarded on beats 0 to 16,
and beats 17 to 47 are null words with id ``X`` and the flags of its beat 16
plus bits 32 and 38, whatever stream 3 shows on beats 18 to 47. SUBSTITUTED
and ORDER_ERRORS each count once and hold the new value from the cycle after
beat 17 leaves.

Every start of a slot is queued on its output lane with the cycle in which
its beat 0 is due at the output ports, ``G + 253`` for the grid point ``G``
that the start gives (start cycle less offset, at the input ports). At each
new start the lane also compacts its queue. A queued event of rank ``r`` (1
for the newest event queued before the new one, 2 for the one before it, up
to 4) that is due under ``60 r`` cycles before the new event is moved to
exactly ``60 r`` cycles before it. Only an early lock's start finds such
events, because every other start lies at least 60 cycles after the one before
it. The instance still sends a moved event at its old time, ``a`` cycles after
the moved beat 0 for an advance ``a``, or sends nothing for it when it gave
way, so the moved event is substituted at beat 0 as above.

ORDER_ERRORS never counts these expected beats. For a moved event, its beat 0
is no order error, and neither is a stream of the lane that becomes valid in
the cycle in which its beat 0 is due or in the 7 cycles after it. This holds
whether the event is sent or leaves no beat (below). A stream that becomes
valid 8 or more cycles after that beat 0 counts as usual, and so does an id
change from beat 1 on in a moved event whose instance beats do start at the
moved beat 0 with its id. For example, an event moved by 3 cycles whose
instance beats rise 3 cycles after the moved beat 0 adds 1 to SUBSTITUTED and
nothing to ORDER_ERRORS, while one whose beats rise 8 cycles after it adds 1
to each.

The collector starts an event only 60 or more cycles after the lane's last
beat 0, because the object lane needs that much between events. An event due
sooner leaves no beat on any stream and sends no jets and no taus. Its
instance beats are dropped, and it counts once in SUBSTITUTED. Only an event
moved by compaction can come due that soon, so the exceptions above apply to
its ORDER_ERRORS.

Registers
---------

All registers are 32 bits wide at word-aligned byte addresses. An access to
an unmapped or unaligned address completes with PSLVERR, has no effect and
reads zero. A write to a read-only register is accepted and has no effect, and
a read of a write-only register (CNT_CLEAR and SPY_CTRL) is accepted, returns
zero and has no effect. Counters are 32-bit, saturating, read-only, and
cleared by the CNT_CLEAR bits.

Chip registers:

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Fields
   * - 0x0000
     - ID
     - RO
     - ``0x42524D31``
   * - 0x0004
     - COMMIT
     - RW1S
     - Bit 0: set to commit the shadow configuration. Reads 1 until every
       instance has loaded it.
   * - 0x0008
     - SOFT_RESET
     - RW
     - Bit ``i``: instance ``i`` held in soft reset
   * - 0x000C
     - CNT_CLEAR
     - WO
     - Bit ``i``: clear instance ``i`` counters. Bit 8: clear chip counters,
       JET_OVERFLOW and TAU_OVERFLOW included.
   * - 0x0010
     - IRQ_STATUS
     - RW1C
     - Bit ``i``: instance ``i`` sent a flagged event. Bit 8: time-multiplex
       error. Bit 9: order error. Bit 10: substituted event, as counted by
       SUBSTITUTED. Bit 11: commit done.
   * - 0x0014
     - IRQ_MASK
     - RW
     - Same bits as IRQ_STATUS
   * - 0x0018
     - TM_ERRORS
     - RO
     - Time-multiplex errors
   * - 0x001C
     - SUBSTITUTED
     - RO
     - Events the collector substituted or cut short
   * - 0x0020
     - ORDER_ERRORS
     - RO
     - Collector order errors not explained by a reset
   * - 0x0024
     - DISCARDED
     - RO
     - Words discarded outside every event window
   * - 0x0028 + 4 x ``s``
     - JET_OVERFLOW ``s`` (``s`` = 0 to 5)
     - RO
     - Events of output lane ``s`` sent with the jet overflow bit
   * - 0x0040 + 4 x ``s``
     - TAU_OVERFLOW ``s`` (``s`` = 0 to 5)
     - RO
     - Events of output lane ``s`` sent with the tau overflow bit

Configuration registers are shadowed, written to all six instances and read
back from instance 0. Writes while COMMIT reads 1 are held with wait states
until it clears. The vertex cut and pile-up weight registers are used as the
specification's sections Vertex association and Pile-up weights describe, and
the defaults of PU_ALPHA0 and PU_WEIGHT come from the weight function given
there. Fields read back as written, and bits above a field read zero.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Fields
     - Default
   * - 0x0100
     - LINK_CONE
     - 19:0, squared track-cluster cone
     - 529
   * - 0x0104
     - MUON_CONE
     - 19:0, squared muon-track cone
     - 2116
   * - 0x0108
     - EP_WINDOW
     - 7:0 minimum, 15:8 maximum E/p, 4 fraction bits each
     - 0x2008
   * - 0x0110 + 4 x ``n``
     - DZ_CUT ``n`` (``n`` = 0 to 3)
     - 9:0, vertex association cut for eta bin ``n``, LSB 0.05 cm
     - 12, 14, 16, 20
   * - 0x0120
     - PU_R0
     - 19:0, ``R0_2``, a neighbour needs ``d2 < R0_2``
     - 4728
   * - 0x0124
     - PU_RMIN
     - 19:0, ``RMIN2``, a neighbour needs ``d2 > RMIN2``
     - 5
   * - 0x0130 + 4 x ``B``
     - PU_ALPHA0 ``B`` (``B`` = 0 to 2)
     - 19:0, signed alpha of weight table entry 0 of band ``B``, LSB 2^-14
     - from the weight function
   * - 0x0140 + 4 x ``n``
     - RES_THR ``n`` (``n`` = 0 to 15)
     - 13:0, residual threshold for bin ``n``
     - ``8 + 4 x n``
   * - 0x0180
     - JET_SEED
     - 19:0, seed threshold of the jet finder, LSB 1/256 GeV as the
       candidate's weighted pT
     - 1280 (5 GeV)
   * - 0x0184
     - JET_CONE
     - 15:0, squared jet cone radius in eta-phi units, a candidate joins when
       ``deta^2 + dphi^2 <= JET_CONE``
     - 8403 (dR below 0.4)
   * - 0x0188
     - TAU_SEED
     - 19:0, seed threshold of the tau builder, LSB 1/256 GeV as the
       candidate's weighted pT
     - 1280 (5 GeV)
   * - 0x018C
     - TAU_CONE
     - 15:0 TAU_SIGNAL, 31:16 TAU_ISO, squared signal and isolation cone
       radii in eta-phi units, a candidate is inside when
       ``deta^2 + dphi^2 <= TAU_SIGNAL`` (or TAU_ISO)
     - 525 (dR below 0.1) and 8403 (dR below 0.4)
   * - 0x0190
     - TAU_STRIP
     - 7:0 TAU_STRIP_ETA, 15:8 TAU_STRIP_PHI, half-widths of the strip in
       eta-phi units, a photon is inside when ``|deta| <= TAU_STRIP_ETA`` and
       ``|dphi| <= TAU_STRIP_PHI``
     - 5 and 22 (a strip of 0.05 by 0.2)
   * - 0x0194
     - TAU_ISO_REL
     - 7:0, relative isolation, 256 is 1.0, a tau is isolated when
       ``256 x iso <= TAU_ISO_REL x pT``
     - 64 (0.25)
   * - 0x0200 + 0x80 x ``B`` + 4 x ``t``
     - PU_WEIGHT ``B``, ``t`` (``t`` = 0 to 31)
     - 15:0, weight of band ``B`` at ``alpha = PU_ALPHA0 + t / 2``, 32768 is 1.0
     - from the weight function

Instance ``i`` registers at ``0x1000 x (i + 1)`` plus:

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Fields
   * - 0x800
     - EVENTS
     - Events started
   * - 0x804
     - FLAGGED
     - Events sent with the error flag
   * - 0x808
     - OVERRUNS
     - Events with a regionizer overrun
   * - 0x80C
     - STATUS
     - Bit 0: active configuration epoch parity. Bit 1: commit pending.
   * - 0x900 + 4 x (3 x ``k`` + ``e``)
     - LINK_ERR
     - Events flagged on link ``k`` (0 to 20) for error ``e`` (0 CRC, 1
       framing, 2 id)
   * - 0xA00 + 4 x (3 x ``r`` + ``t``)
     - TRUNC
     - Objects of type ``t`` (0 track, 1 cluster, 2 muon) dropped in region
       ``r``
   * - 0xC00
     - SPY_CTRL
     - WO, commands (see Spy memory)
   * - 0xC04
     - SPY_STATUS
     - RO, bits 2:0 state, bit 8 done
   * - 0xC08
     - SPY_RECORDED_ID
     - RW, id of the captured event
   * - 0xC0C
     - SPY_PLAY_LEFT
     - RO, bits 7:0 playbacks not yet started
   * - 0xC10
     - SPY_DISCARDED
     - RO counter, live beats dropped by playback
   * - 0xC14
     - SPY_ADDR
     - RW, bits 5:0 word, bits 13:8 row
   * - 0xC18
     - SPY_DATA
     - RW, memory word at SPY_ADDR, with wait states

On the vertex link (``k`` = 20) a CRC-8 error counts as CRC and an event id
mismatch as id. TLAST low, a second beat, a beat after cycle 31 and a missing
word count as framing.

APB transfers
~~~~~~~~~~~~~

Every transfer has at least one wait state, because PREADY, PSLVERR and PRDATA
leave from flops. Let the access phase of a transfer (PSEL and PENABLE high)
begin in cycle ``A``. The wait states are the cycles of the access phase with
PREADY low, so a transfer with ``w`` wait states has PREADY high in cycle
``A + w`` and in no other cycle. PSLVERR and PRDATA are valid in that cycle and
zero in every cycle in which PREADY is low. PRDATA is also zero for a write
and for a transfer with PSLVERR.

Chip registers and configuration writes complete without an answer from the
instances. A configuration write is sent to all six instances, and any other
access goes to one instance (see Instance ports). The CSR sends the strobe in
cycle ``A + 1``, the instance answers in cycle ``A + 2``, and PREADY follows in
the next cycle. SPY_DATA answers two cycles later and a PLAY command eight,
while the spy reads its memory.

.. list-table::
   :header-rows: 1

   * - Access
     - Wait states
     - PSLVERR
   * - Chip register read or write, CNT_CLEAR read included
     - 1
     - Only for SOFT_RESET, CNT_CLEAR and the chip counters while ``rst_n``
       is asserted in cycle ``A``
   * - Unmapped or unaligned address
     - 1
     - Yes
   * - Configuration write, to all six instances, with COMMIT reading 0 in
       cycle ``A``
     - 1
     - No
   * - Configuration write while COMMIT reads 1
     - ``1 + n``, where ``n`` is the number of cycles from ``A`` on in which
       COMMIT reads 1
     - No
   * - Configuration read, from instance 0
     - 3
     - No
   * - Instance register read or write, SPY_CTRL read included
     - 3
     - Only when the spy refuses it (see Spy memory)
   * - SPY_DATA read or write that the spy accepts
     - 5
     - No
   * - SPY_CTRL write that starts a playback
     - 11
     - No
   * - Instance register access while the instance is held in soft reset,
       or with ``rst_n`` asserted in cycle ``A``
     - 1
     - Yes
   * - Instance register access with ``rst_n`` first asserted in cycle ``R``,
       after ``A`` and no later than the answer
     - ``R - A + 1``
     - Yes

COMMIT reads 1 in a cycle when a COMMIT read whose access phase begins in that
cycle returns 1 (see Configuration epochs). For example, the COMMIT at
``A = 1100`` in that section is copied in cycle 1305 and reads 0 from cycle
1307, so a shadow write whose access phase begins in cycle 1200 has
``1 + 107 = 108`` wait states. A configuration read is answered during
``rst_n`` and while instance 0 is held in soft reset, with 3 wait states. A
SPY_DATA access or a spy command that the spy refuses is answered at once, with
3 wait states and PSLVERR.

``s_apb_presetn`` resets the APB slave at the clock edge, like every reset of
the block. With the reset low in cycles ``X`` to ``Y - 1``, PREADY, PSLVERR
and PRDATA are zero from cycle ``X + 1`` to cycle ``Y``, the first cycle after
the rise. In cycle ``X`` they show what they would have shown without the
reset, and after power-up their value in that cycle is unknown, so the master
must ignore them while PRESETn is low, as APB requires. A transfer whose access
phase began in cycle ``X`` or later has no effect. One whose access phase began
earlier has taken effect as it would have without the reset, unless the reset
clears that register (shadow configuration, COMMIT, SOFT_RESET, IRQ_STATUS and
IRQ_MASK), and it gets no PREADY after cycle ``X``. For example, a
CNT_CLEAR whose access phase begins in cycle ``X - 1`` clears the counters it
names, while one that begins in cycle ``X`` clears none. A configuration write
held by COMMIT is lost with the shadow registers. The first transfer after the
reset may have its setup phase in cycle ``Y`` and takes the wait states of the
table, unless the reset cut short an access to a spy register.

The spy belongs to the datapath reset, so it still answers a spy register
access whose access phase began before cycle ``X``. The CSR drops that answer,
and no transfer begins until it has arrived or ``rst_n`` has been asserted,
because the spy ignores a new access while it is busy. Let ``P`` be the cycle
in which the cut transfer would have had PREADY without the reset, or the cycle
after the first cycle from ``X`` on in which ``rst_n`` is asserted, whichever is
earlier. A transfer whose access phase begins in cycle ``A`` before ``P`` is
handled as if it began in cycle ``P``, so it takes ``P - A`` wait states more
than the table gives. This is at most 8, for a PLAY write cut in its first
access cycle by a reset of one cycle. For example, with a PLAY write whose
access phase begins in cycle 100 and ``s_apb_presetn`` low in cycle 103 only,
a SPY_STATUS read with its setup phase in cycle 104 begins its access phase in
cycle 105, is handled as if it began in cycle 111 and completes with 6 + 3 = 9
wait states, reading playback armed.

Counter timing
~~~~~~~~~~~~~~

Each count lands in one fixed cycle. The table gives, at the chip ports, the
first cycle in which the counter holds the new value. ``G`` is the event's
grid point at the input ports and ``n`` the offset of the header that claimed
the event (0 unless the lane's earliest header is missing). For example, a
flagged event with ``G = 1000`` adds to FLAGGED in cycle 1251, two cycles
before its beat 0 leaves.

.. list-table::
   :header-rows: 1

   * - Counter
     - Adds
     - New value from cycle
   * - EVENTS
     - 1 per accepted event start
     - ``G + n + 5``
   * - LINK_ERR
     - 1 per link and error kind flagged in the event
     - ``G + 41``
   * - TRUNC
     - Objects truncated at the cap, from the close report
     - ``G + 93``
   * - OVERRUNS
     - 1 per event with a regionizer overrun
     - ``G + 94``
   * - FLAGGED
     - 1 per event that the instance sends with bit 32
     - ``G + 251``
   * - SPY_DISCARDED
     - Live beats of one cycle ``c`` at the input ports
     - ``c + 5``
   * - TM_ERRORS
     - 1 per time-multiplex error, for a header in cycle ``c``
     - ``c + 4``
   * - DISCARDED
     - Words of one cycle ``c`` at the input ports
     - ``c + 6``
   * - SUBSTITUTED
     - 1 per event, at its first null beat, which leaves in cycle ``c``. For
       an event that leaves no beat, ``c`` is the cycle in which its beat 0
       was due.
     - ``c + 1``
   * - ORDER_ERRORS
     - 1 per order error, seen on a beat that leaves (or would leave) in
       cycle ``c``
     - ``c + 1``
   * - JET_OVERFLOW
     - 1 per event whose jet beats carry bit 42
     - ``G + 426``, the cycle after jet beat 0
   * - TAU_OVERFLOW
     - 1 per event whose tau beats carry bit 42
     - ``G + 364``, the cycle after tau beat 0

TRUNC also counts the objects that reach a force-closed region after its
close. They arrive through the elastic part of the regionizer, so their cycle
is not fixed at the ports. They only occur with input beyond the link limits,
and the event is then flagged as an overrun. The instance counts FLAGGED for
its own flag (bit 32 as the instance sends it), so an event that the collector
substitutes or cuts short still counts as the instance flagged it. An event
that gave way (see Instance ports) sends nothing and does not count. When
TM_ERRORS, SUBSTITUTED or ORDER_ERRORS have counts from more than one lane in
the same cycle, the extra counts land one per cycle in the cycles that follow.

The rows from LINK_ERR to FLAGGED hold for an event whose start gives its own
grid point. An event that a slot started on a grid ``d`` cycles late or early
(see Event ids and the distributor) has these counts ``d`` cycles later or
earlier, because the instance never moves an event. The overflow rows follow
the event's candidate beat 0 as it leaves the collector, and an event that
leaves no beat or leaves as null beats sends no overflow.

An APB read with its access phase beginning in cycle ``X`` returns the value
that a chip register holds in cycle ``X`` and that an instance register holds
in cycle ``X + 1``. A CNT_CLEAR write with its access phase beginning in cycle
``A`` makes the counters it names read zero in cycle ``A + 2``. A count whose
new value would first be held in cycle ``A + 2`` or earlier is cleared, and one
from cycle ``A + 3`` on is kept.

Resets clear counts, and no count of an event is ever made up later:

- A soft reset of instance ``i`` (SOFT_RESET access phase beginning in cycle
  ``A``, cleared by a write beginning in cycle ``B``) makes every counter of
  the instance read zero from cycle ``A + 3`` and holds them at zero. A count
  that lands in cycle ``A + 2`` or earlier is seen until then. Every count due
  later is lost, and the events in flight never count afterwards.
  Once the instance runs again, its counters hold only the counts of events
  whose start reaches it from cycle ``B + 2`` on, which are those with
  ``G + n >= B - 1``. An event that leaves whole because its beat 47 leaves
  before ``A + 5`` still loses its counts, because they all landed before
  the reset. The chip counters are not touched, so SUBSTITUTED and
  ORDER_ERRORS count the events that the reset cuts short or substitutes.
- ``rst_n``, first low in cycle ``R``, clears the chip counters from cycle
  ``R + 1`` and the instance counters from cycle ``R + 2``. The counts of
  every event in flight are lost, including a SUBSTITUTED or ORDER_ERRORS
  count still waiting behind another lane's.

Interrupt timing
~~~~~~~~~~~~~~~~

IRQ_STATUS bit ``i`` (0 to 5) is set by the strobe that adds to FLAGGED of
instance ``i``, and bits 8, 9 and 10 by the strobes of TM_ERRORS,
ORDER_ERRORS and SUBSTITUTED. A bit therefore reads 1 from the cycle in which
its counter first holds the new value, as given in Counter timing, and
``irq`` is asserted in that same cycle when the bit is unmasked. Bit 11 is set
in the first cycle in which COMMIT reads 0 after a commit.

An IRQ_STATUS read with its access phase beginning in cycle ``X`` returns the
bits held in cycle ``X``, as for a chip counter. An instance counter is read
one cycle later, so FLAGGED can show a count one cycle before its bit does.
For example, a flagged event of instance 2 with ``G = 1000`` sets bit 2 in
cycle 1251. A read of IRQ_STATUS whose access phase begins in cycle 1250
returns bit 2 clear, while a read of FLAGGED beginning in cycle 1250 already
returns the new count.

A write to IRQ_STATUS with its access phase beginning in cycle ``A`` clears
the bits it names from cycle ``A + 1``. A bit that is set again in cycle
``A + 1`` stays set, because a new event wins over the clear. A write to
IRQ_MASK takes effect from cycle ``A + 1`` as well.

JET_OVERFLOW and TAU_OVERFLOW set no IRQ_STATUS bit. The bits follow the strobes, not the counter values. CNT_CLEAR does not change
IRQ_STATUS, and a saturated counter still sets its bit. A count that a reset
removes in the cycle in which it would land (the first cycle in which the
counter reads zero after ``rst_n`` or a soft reset) still sets its bit, and
the counts that the reset removes after that set none. ``s_apb_presetn`` low
in cycles ``X`` to ``Y - 1`` clears IRQ_STATUS and IRQ_MASK from cycle
``X + 1``, and a bit that would be set in cycles ``X + 1`` to ``Y`` is lost.

Spy memory
----------

Every instance has a memory of 64 rows. A row holds one cycle of the
instance's 21 links as the distributor delivers them, and row ``r`` of an
event is the cycle ``T0 + r``. Only rows 0 to 59 take part in a capture or a
playback. Rows 60 to 63 are plain storage for software, which the spy never
writes. A row is 48 words of 32 bits:

.. list-table::
   :header-rows: 1

   * - Word
     - Contents
   * - 2 x ``k``
     - TDATA bits 31:0 of link ``k`` (0 to 20, 20 is the vertex link)
   * - 2 x ``k`` + 1
     - TDATA bits 63:32 of link ``k``
   * - 42
     - Bit ``k``: TVALID of link ``k``
   * - 43
     - Bit ``k``: TLAST of link ``k``
   * - 44 to 47
     - Zero after a capture, ignored by playback

A capture stores TDATA and TLAST as zero for a link without TVALID.

SPY_CTRL takes one command per write. Bits 3:0 must hold exactly one of the
command bits below, or none, in which case the write has no effect. A command
acts from the instance's answer, one cycle before PREADY. In the table ``A`` is
the first cycle of the access phase of the SPY_CTRL write.

.. list-table::
   :header-rows: 1

   * - Bits
     - Command
     - Effect
   * - 0
     - CAPTURE
     - Arm a capture. The next event whose start reaches the instance in
       cycle ``A + 2`` or later is written to rows 0 to 59, and its event id
       to SPY_RECORDED_ID. A start reaches the instance in cycle
       ``G + n + 3`` (see Events around a soft reset), so with ``n = 0`` a
       capture takes grid points from ``A - 1`` on.
   * - 1
     - PLAY
     - Arm a playback of the count in bits 23:16 (1 to 255). Each of the
       next that many events whose start reaches the instance in cycle
       ``A + 10`` or later has its input replaced by rows 0 to 59. The write
       takes eight wait states more than the other instance registers, while
       rows 0 to 7 are read.
   * - 2
     - CLEAR
     - Write zero to all 64 rows, which takes 64 cycles.
   * - 3
     - STOP
     - Cancel an armed capture or the playbacks not yet started. An event
       whose window has begun is completed. An event whose start reaches the
       instance in cycle ``A + 1`` is still captured or played.

.. list-table:: SPY_STATUS
   :header-rows: 1

   * - Bits
     - Field
   * - 2:0
     - State: 0 idle, 1 capture armed, 2 capturing, 3 capture finishing, 4
       playback being armed (never read, because the PLAY write is still in
       progress), 5 playback armed, 6 playing, 7 clearing
   * - 8
     - Done: the last CAPTURE, PLAY or CLEAR finished. Cleared when the next
       one is accepted.

A command's state shows from the cycle after its strobe reaches the instance,
and capturing or playing from the cycle after the event's start. From
``T0 + 60`` the spy is idle with done set, or shows capture finishing for
``n`` cycles after a start ``n`` cycles late, or playback armed while
playbacks are left. CLEAR shows state 7 for 64 cycles. STOP of an armed
capture or playback leaves done clear, and a playback stopped while it plays
sets done when its event ends.

A played event keeps the live event's grid point, its slot and its event id,
so it leaves on TUSER with the live id and bit 40 set, and the distributor's id
sequence is not disturbed. Its object headers and vertex word are checked
against SPY_RECORDED_ID instead of the live id. An event written by software
must therefore carry the instance's slot in its headers and the id that
software writes to SPY_RECORDED_ID. Every live beat that arrives while a
played event replaces the input, from its event start to row 59, is dropped
and counted in SPY_DISCARDED.

The event start of a chip lane falls on the grid point. Where an instance
sees its start ``n`` cycles after T0 (its earliest header missing), a capture
records from row ``n`` and writes rows 0 to ``n - 1`` as zero after the
window, and a playback replaces the input from the start on, beginning with
row ``n`` in the start cycle. For example, a window captured on its grid point
and played into a start 3 cycles late sends rows 3 to 59, and rows 0 to 2 are
not sent.

A start with an advance can be accepted in rows 53 to 59 of the event before
it (see Instance ports), while a capture or a playback of that event still
runs, and it ends the capture or playback in its own cycle. A capture writes
no row in that cycle. It then writes zero to the rows from that cycle's row to
row 59, and after them to rows 0 to ``n - 1`` of a capture that started ``n``
cycles late, showing capture finishing meanwhile, and the spy is then idle
with done set. For example, a capture of a start 3 cycles late that a start
meets in its row 55 writes zero to rows 55 to 59 and 0 to 2. A playback stops
replacing the input in that cycle, so that cycle and the new event run live,
and their beats do not count in SPY_DISCARDED. The spy is idle with done set
from the next cycle, the playbacks not yet started are not run, and
SPY_PLAY_LEFT keeps their number. The new event is neither captured nor
played. A start without an advance always comes at row 60 or later, once the
event before it has stopped capturing or playing.

Software reaches the memory through SPY_ADDR and SPY_DATA. An accepted
SPY_DATA read or write takes two wait states more than the other instance
registers. A write reads the row of the word, merges the enabled bytes and
writes the row back, because the macro has no write mask. SPY_ADDR is not
incremented.

Requests that meet on the spy have these outcomes:

.. list-table::
   :header-rows: 1

   * - Request
     - Spy state
     - Outcome
   * - SPY_DATA read or write
     - Any state but idle
     - PSLVERR, no effect, zero data
   * - SPY_DATA with SPY_ADDR word 48 or above
     - Any
     - PSLVERR, no effect
   * - CAPTURE, PLAY or CLEAR
     - Any state but idle
     - PSLVERR, no effect
   * - More than one command bit, or PLAY with count zero
     - Any
     - PSLVERR, no effect
   * - SPY_RECORDED_ID write
     - Any state but idle
     - PSLVERR, no effect
   * - STOP
     - Any
     - Accepted, with the outcome for an event start given in the SPY_CTRL
       table
   * - SPY_ADDR write, register reads
     - Any
     - Accepted

The spy belongs to the instance's datapath reset. ``rst_n`` or the instance
soft reset ends a capture, playback or clear at once and returns every spy
register to zero, SPY_RECORDED_ID included. The memory itself is not reset.
After a capture is cut short, the rows written before the reset hold the new
event and the later rows their old contents. A playback never writes the
memory, so it keeps the stored event, and software that plays it again after
the reset must first write its id to SPY_RECORDED_ID. A SPY_DATA write that is
in flight when ``rst_n`` is asserted completes with PSLVERR and may or may not
have reached the memory. A PLAY write in flight completes with PSLVERR and
leaves the spy idle.

Configuration epochs
--------------------

Every event sees one configuration in all stages. Setting COMMIT makes every
instance copy the shadow registers into a new configuration epoch, and the
epoch's parity appears in TUSER bit 41 of the events that use it. An instance
copies in a single cycle, its copy cycle. An event takes the epoch that is
current when its start reaches the instance (``s_evt_valid``), three cycles
after its grid point. An event whose start reaches the instance in the copy
cycle keeps the old epoch, and one that arrives a cycle later takes the new
one.

The copy cycle of an instance is the later of two cycles:

- The cycle after the first cycle of the access phase of the COMMIT write,
  ``A + 1`` for an access phase that begins in cycle ``A``. It is also the
  first cycle with ``cfg_commit_req`` high at the instance ports.
- The end of the drain of the instance's previous copy, 304 cycles after that
  copy, when no event of the older epoch is still in flight. A datapath reset
  ends the drain early, so the copy can happen in the cycle after the first
  cycle in which the instance is in reset (see Reset timing). A copy made
  while the instance is in reset starts no drain.

At the input ports this means that a COMMIT with its access phase beginning
in cycle ``A`` and no drain pending gives the new configuration to every event
whose grid point is ``A - 1`` or later, and the old one to events up to
``A - 2``. An event whose earliest header arrives in the copy cycle, or one or
two cycles before it, already takes the new epoch. For example, a COMMIT at
``A = 1000`` is copied in cycle 1001. An event with grid point 998 keeps the
old configuration and one with grid point 999 uses the new one. A second
COMMIT at ``A = 1100`` waits for the drain and is copied in cycle 1305, so it
is used from grid point 1303 on.

COMMIT clears in the cycle after the last instance copies, so a read of COMMIT
whose access phase begins two or more cycles after the latest copy cycle of
the six instances returns 0. At the instance ports ``m_commit_ack`` rises in
the cycle after the copy. A shadow write that meets a pending COMMIT waits for
it. ``s_apb_presetn`` abandons the copy of every instance whose copy cycle is
not before the first cycle of that reset.

Instance ports
--------------

``brm_instance`` is used by the chip top and by the instance-level testbench.
Its T0 is the cycle in which its event start would have been seen had the
earliest header been on the grid point, so T0 equals the start cycle minus
``s_evt_offset``. The age of an event is the number of cycles since its
T0.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - 1
     - ``rst_n`` is the datapath reset (chip reset or soft reset), which takes
       effect one cycle late (see Reset timing)
   * - ``cfg_rst_n``
     - in
     - 1
     - Low while the chip ``rst_n`` and ``s_apb_presetn`` are both low
   * - ``presetn``
     - in
     - 1
     - Shadow register reset
   * - ``s_evt_valid``
     - in
     - 1
     - Event start. It is accepted when the age of the newest event plus
       ``s_evt_advance`` is at least 60 + ``s_evt_offset``, and ignored
       otherwise.
   * - ``s_evt_id``
     - in
     - 32
     - Event id
   * - ``s_evt_slot``
     - in
     - 3
     - Slot
   * - ``s_evt_offset``
     - in
     - 3
     - Cycles since the grid point, 0 to 7
   * - ``s_evt_advance``
     - in
     - 3
     - Cycles by which an early lock moved the slot's grid, 0 to 7. Non-zero
       only with ``s_evt_offset`` zero.
   * - ``s_axis_obj_tdata``, ``_tvalid``, ``_tlast``
     - in
     - 20 x 64, 20, 20
     - Object links, link ``k`` at ``[64*k +: 64]``
   * - ``s_axis_vtx_tdata``, ``_tvalid``, ``_tlast``
     - in
     - 64, 1, 1
     - Vertex link
   * - ``m_axis_cand_tdata``, ``_tvalid``, ``_tlast``, ``_tuser``
     - out
     - 6 x 64, 6, 6, 6 x 48
     - Output streams
   * - ``s_reg_wr``, ``s_reg_rd``
     - in
     - 1
     - Register bus strobes, one cycle each
   * - ``s_reg_addr``
     - in
     - 12
     - Byte offset, 0x100 to 0x37F for configuration, 0x800 to 0xAFF and
       0xC00 to 0xC1B for the instance registers
   * - ``s_reg_wdata``
     - in
     - 32
     -
   * - ``s_reg_strb``
     - in
     - 4
     - Byte strobes of a write, as ``s_apb_pstrb``
   * - ``m_reg_rdata``
     - out
     - 32
     - Valid while ``m_reg_ready`` is high
   * - ``m_reg_ready``
     - out
     - 1
     - One-cycle answer to each strobe, in the cycle after it. SPY_DATA and
       a SPY_CTRL write that starts a playback answer later by their extra
       wait states (see Spy memory).
   * - ``m_reg_error``
     - out
     - 1
     - Asserted with ``m_reg_ready`` when the access was refused and had no
       effect
   * - ``cfg_commit_req``
     - in
     - 1
     - Level, COMMIT pending
   * - ``m_commit_ack``
     - out
     - 1
     - High once this instance has copied the shadow for the pending COMMIT,
       low when ``cfg_commit_req`` is low
   * - ``cnt_clear``
     - in
     - 1
     - Pulse, clears this instance's counters
   * - ``m_flagged_event``
     - out
     - 1
     - Pulse per event sent with the error flag
   * - ``m_jet_cfg0``, ``m_jet_cfg1``
     - out
     - 36 each
     - JET_CONE (bits 35:20) and JET_SEED (bits 19:0) of the active
       configuration bank of epoch parity 0 and 1
   * - ``m_tau_cfg0``, ``m_tau_cfg1``
     - out
     - 76 each
     - TAU_ISO_REL (bits 75:68), TAU_STRIP_PHI (67:60), TAU_STRIP_ETA
       (59:52), TAU_ISO (51:36), TAU_SIGNAL (35:20) and TAU_SEED (19:0) of
       the active configuration bank of epoch parity 0 and 1

A start that only its advance lets in, with the newest event's age under
60 + ``s_evt_offset``, makes that newest event give way. The event then issues
no region loads, so that the region pipelines keep their 20-cycle slots, and
no output start, so nothing leaves the instance for it. Its output cycles
248 to 295 carry no beat, ``m_flagged_event`` stays low and FLAGGED does not
count it. The rest of its schedule stays where it was. It still counts in
EVENTS, its receiver flags still reach LINK_ERR, and its region close still
gives its TRUNC and OVERRUNS counts and pops its regionizer banks, so the
stores rotate as usual. The collector sends a flagged null event in its
place. No event's T0 moves after its start. The distributor's starts always
meet the acceptance rule.

For example, take an event with T0 in cycle 1000 and a start with offset 0
and advance 2 in cycle 1058. The age 58 plus 2 reaches 60, so the start is
accepted with T0 1058, and the event of cycle 1000 gives way. It sends no
beat in cycles 1248 to 1295, and the new event's beats leave in cycles 1306
to 1353.

At the instance ports the header window runs from cycle 0 to 7 after T0 and
the event window from 0 to 31, and the 48 output beats leave in cycles 248 to
295. The instance latency of ``300 - 3 - 2`` cycles leaves three cycles for
the distributor and two for the collector.

The CSR keeps one register-bus access open at a time. A configuration write
goes to every instance and does not wait for an answer. Any other access goes
to one instance, and the APB transfer waits for ``m_reg_ready`` of that
instance and completes with PSLVERR when ``m_reg_error`` comes with it.
