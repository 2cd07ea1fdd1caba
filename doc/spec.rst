Broome-PFC specification
========================

Broome-PFC correlates tracks, calorimeter clusters and muons of one collider
event into particle-flow candidates for a Level-1 trigger. The chip holds six
instances behind a time-multiplex distributor and collector. Events arrive every
10 cycles and the distributor hands each one to the instance of its slot, which
therefore sees one event every 60 cycles. The collector returns each event on
its slot's output lane exactly 300 cycles after its first input word.

Inside an instance, 20 link receivers check and forward objects, the
regionizer sorts them into 18 overlapping eta-phi regions through a 20 x 18
crosspoint crossbar, and six region pipelines build candidates for three
regions each. The regionizer is the only elastic part. Everything after it runs
on a fixed schedule counted from the event's grid point, so we never stall a
link and never wait for data.

Word formats, port timing and registers are specified in the Broome-PFC
interface document. The event schedule below shows the port windows only to
place the internal stages among them.

Event schedule
--------------

All times are instance cycles from T0, the grid point as seen at the instance
ports. Region slot ``j`` (0 to 2) of every pipeline adds ``20 x j`` to every
time from the load on. Slot ``j`` of pipeline ``p`` is region ``3p + j``.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Event
   * - 0 to 7
     - Header window
   * - 0 to 31
     - Event window
   * - 36
     - Receiver flags are sampled into the event context
   * - 87
     - Latest arrival of an event's last bundle at its store, within the link
       limits
   * - 88
     - Close. A region that has not completed is force-closed.
   * - 89
     - Close report (overruns and drops). Load of region slot 0.
   * - 93
     - Linker start
   * - 117
     - Particle-flow builder start
   * - 137
     - Weight stage start
   * - 169
     - Sorter start
   * - 189
     - Packer writes the region into its output ring
   * - 248 to 295
     - Output beats 0 to 47 on all six streams

A stage that starts at cycle ``S`` may read its input register during cycles
``S`` to ``S + 19``, and its own output register holds the result from
``S + L`` to ``S + L + 19``, where ``L`` is the stage latency. The start of the
next stage is ``S + L``. The latencies are load 4, linker 24, builder 20,
weight 32 and sorter 20, and the load and weight stages are sized for vertex
association and the pile-up weight engine.

Algorithms
----------

Region geometry
~~~~~~~~~~~~~~~

Let ``q = phi + 720`` reduced into 0 to 1439. Sector ``k`` (0 to 5) has its core
at ``240k <= q < 240k + 240`` and holds an object when
``(q - 240k + 57) mod 1440 < 354``. Band 0 has its core at ``eta < -184``
and holds ``eta < -127``. Band 1 has its core at ``-184 <= eta < 184`` and holds
``-241 <= eta < 241``. Band 2 has its core at ``eta >= 184`` and holds
``eta >= 127``. Region ``r = 3k + b`` holds the object when both sector ``k``
and band ``b`` hold it, and the object is core in ``r`` when both cores contain
it. Every object is core in exactly one region and held by one to four.

The region-local phi is ``lphi = phi - (240k - 600)`` reduced into -720 to 719.
It lies within -177 to 177 for every object that the region holds.

Tie-break key and truncation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An object's key is ``32 x link + position``, where position counts the
objects of its packet from 0. Object A ranks above B when its pT is higher, or
equal with a lower key. Each region keeps, per type, the highest-ranked objects
of the event up to its cap (24 tracks, 16 clusters, 4 muons) in rank order, and
counts the rest as dropped.

A muon's pT is used for this ranking and nowhere else. The linker reads only
the muon's position, and a muon candidate carries the pT of its track. A
muon's pT therefore changes the output only in a region that holds more than
four muons, where it decides which muons are kept and with them which tracks
become muon candidates.

Linker
~~~~~~

Distances use ``d2 = (eta_a - eta_b)^2 + (lphi_a - lphi_b)^2``. An object is
inside a cone when ``d2 <= cone``, where the cone register holds the squared
radius. Each muon links to the inside track with the smallest ``d2``, ties to
the lower track index. A track linked by any muon is muon-linked. Each track
links to the inside cluster with the smallest ``d2``, ties to the lower cluster
index. A muon-linked track keeps no cluster link. Indices are positions in the
region's rank order.

Particle-flow builder
~~~~~~~~~~~~~~~~~~~~~

``sum[c]`` is the pT sum of tracks linked to cluster ``c``. Track ``t`` gives
candidate ``t``:

* muon if muon-linked,
* electron if linked to an EM cluster ``c`` with
  ``ep_min x pt_t <= 16 x pt_c <= ep_max x pt_t``,
* charged hadron otherwise.

It carries the track's pT, eta, phi, charge, z0 and core bit. Cluster ``c``
gives candidate ``24 + c``:

* with no linked track, its full pT,
* with linked tracks, ``pt_c - sum[c]`` if that exceeds ``RES_THR[n]`` with
  ``n = min(15, sum[c] >> 4)``, and no candidate otherwise.

Its type is photon for an EM cluster and neutral hadron otherwise. It carries
the cluster's eta, phi and core bit, charge zero.

Vertex association
~~~~~~~~~~~~~~~~~~

The load stage tags every track of the region primary or pile-up. A track is
primary when ``abs(z0 - z_pv) <= DZ_CUT[n]``, where ``z_pv`` is the z0 of the
event's vertex word and the bin ``n`` comes from the track's own eta:

.. list-table::
   :header-rows: 1

   * - ``abs(eta)``
     - Bin
   * - 0 to 183
     - 0
   * - 184 to 367
     - 1
   * - 368 to 551
     - 2
   * - 552 and above
     - 3

The difference is taken on the sign-extended 10-bit fields, so it never wraps.
Because the bin depends on the track alone, a track held by two regions gets
the same tag in both. When the vertex word arrived with its valid bit clear,
no primary vertex was found upstream, and we tag every track primary. Pile-up
rejection is then left to the neutral weights alone, which still see every
track. A muon or electron candidate inherits the tag of its track.

Pile-up weights
~~~~~~~~~~~~~~~

A charged candidate (types 1 to 3, candidates 0 to 23) gets weight 1.0 when
its track is primary and 0 otherwise, so pile-up charged candidates have zero
weighted pT and are never sent. A neutral candidate (types 4 and 5,
candidates 24 to 39) gets a weight from the activity of primary charged
candidates around it, in the PUPPI style:

``alpha = ln(sum over j of pT_j^2 / dR_j^2)``

where ``j`` runs over the valid primary charged candidates of the region, halo
included, with ``RMIN2 < d2 < R0_2``. Here ``d2`` is the distance of the
linker, ``(eta_n - eta_j)^2 + (lphi_n - lphi_j)^2`` in region-local units, so
neighbours across the phi wrap are found like any other. The weight is a
function of alpha from a programmable table of the region's eta band.

All arithmetic is on integers, and every step below is exact as written
(``>>`` is an arithmetic shift that rounds towards minus infinity, ``lead(x)``
is the position of the highest set bit of ``x``). A model must follow it bit
for bit.

Reciprocal of the distance. For ``d2 >= 1`` let ``e = lead(d2)`` and
``x = d2 << (19 - e)``, a 20-bit value with bit 19 set. With ``i = x[18:13]``
and ``g = x[12:1]``:

``rcp = RT[i] - ((RD[i] * g + 2048) >> 12)``

so ``rcp`` is close to ``2^(16+e) / d2`` and lies in 32768 to 65536. The
table has 65 entries, ``RT[i] = round(2^16 * 64 / (64 + i))``, and
``RD[i] = RT[i] - RT[i+1]`` for ``i`` = 0 to 63.

Squared pT. For the charged candidate's pT ``p`` (LSB 0.25 GeV), let
``s = p * p``, ``k = lead(s)`` and ``m = s >> (k - 15)`` if ``k >= 15``,
otherwise ``m = s << (15 - k)``. ``m`` lies in 32768 to 65535. A candidate with
``p = 0`` adds nothing.

Term and sum. ``q = m * rcp`` and, with ``h = k - e - 7``, the term is
``q << h`` for ``h >= 0`` and ``q >> -h`` otherwise. The term is the neighbour's
``pT^2 / d2`` in units of 2^-24. The sum ``S`` of all terms of the neutral
saturates at ``2^48 - 1``.

Log. For ``S > 0`` let ``b = lead(S)`` and ``y = S << (47 - b)``, a 48-bit value
with bit 47 set. With ``i = y[46:41]`` and ``g = y[40:31]``:

``lnm = LT[i] + ((LD[i] * g + 512) >> 10)``

``alpha = ((b - 24) * 726817 + 16 * lnm + 32) >> 6``

``alpha`` is ``ln(S)`` in units of 2^-14, signed, and fits 20 bits. The log
table has 65 entries, ``LT[i] = round(2^16 * ln(1 + i / 64))``, and
``LD[i] = LT[i+1] - LT[i]``. The constant 726817 is ``round(2^20 * ln 2)``.

Weight. Band ``B`` (the region's band, 0 to 2) has an origin ``ALPHA0[B]``
(20 bits, signed, units of 2^-14) and a table ``W[B][0..31]`` of 16-bit
weights, where 32768 is 1.0, with entries 0.5 apart in alpha (8192 units).
Let ``u = alpha - ALPHA0[B]``:

* ``S = 0`` (no neighbour) or ``u < 0``: ``w = W[B][0]``,
* ``u >= 31 * 8192``: ``w = W[B][31]``,
* otherwise, with ``t = u >> 13`` and ``f = u & 8191``:
  ``w = W[B][t] + (((W[B][t+1] - W[B][t]) * f + 4096) >> 13)``.

Weighted pT. Every candidate gets ``wpt = (pt * w + 256) >> 9``, saturated to
``2^20 - 1``, with ``w`` = 32768 for a primary charged candidate and 0 for a
pile-up one. With weight 1.0, ``wpt = 64 * pt``. The weight field of the
output word of a neutral is ``(w + 32) >> 6``, saturated to 1023.

Default tables. The defaults sample a continuous weight function of the
physical alpha, ``alpha_phys = ln(sum pT^2 / dR^2)`` with pT in GeV and dR in
radians. Because pT has an LSB of 0.25 GeV and the angular unit is pi/720,
``alpha_phys = alpha + C`` with ``C = ln((720 / pi)^2 / 16) = 8.09645``. The
function is the chi-square form of PUPPI with one degree of freedom, with a
median ``M`` and an RMS ``R`` of alpha per band:

``w(alpha_phys) = 0`` for ``alpha_phys <= M``, and
``erf((alpha_phys - M) / (R * sqrt(2)))`` above, which is the chi-square
cumulative distribution at ``(alpha_phys - M)^2 / R^2``.

The defaults are ``ALPHA0[B] = round((M - C) * 2^14)`` and
``W[B][t] = round(32768 * w(M + t / 2))``, so entry 0 sits exactly at the
median, where the function has its kink.

.. list-table::
   :header-rows: 1

   * - Band
     - ``M``
     - ``R``
   * - 0
     - 5.9
     - 4.0
   * - 1
     - 5.9
     - 4.5
   * - 2
     - 5.9
     - 4.1

These are the median and RMS of alpha around the pile-up charged tracks that
have a primary neighbour, in the testbench's physics events at 120 pile-up
vertices (the ``accuracy_high`` run of ``make test``). The median is the
same in every band, so every default ``ALPHA0`` is -35987 (``0xF736D`` in 20
bits). The distance cuts default to ``R0_2 = 4728`` and ``RMIN2 = 5``, the
integer forms of ``0.01 < dR < 0.3`` (with ``dR = sqrt(d2) * pi / 720``).

Precision. The table interpolations are good to better than 10^-4 in
relative terms, and ``alpha`` carries 14 fractional bits, so the error of
alpha stays near 2 x 10^-4. Just above the median a weight is proportional to
``alpha_phys - M``, and its relative error is the alpha error divided by that
distance, so 3 % accuracy holds once a neutral's alpha lies more than about
0.01 above the median. The 0.5 step of the weight table with linear
interpolation adds at most ``1 / (32 R^2)`` of relative error, and the 32
entries reach 15.5 past the median, where the function is within 0.1 % of 1.0
for the default RMS values. The weighted-pT LSB of 1/256 GeV limits neutrals
with ``pt * w`` below about 0.07 GeV.

Sorter and output
~~~~~~~~~~~~~~~~~

A candidate is eligible when it is core in its region and its weighted pT is
non-zero. The sorter ranks eligible candidates by weighted pT, ties to the
lower candidate index, and sends the first 16. A flagged event (TUSER bit 32)
sends only null words.

Jet finder
~~~~~~~~~~

The object lane of output lane ``s`` finds up to 16 seeded-cone jets on the 288
candidates that the lane's six streams send for one event. We number the
candidates ``c = 48 p + t`` for stream ``p`` and beat ``t``, so region
``r = 3 p + b`` holds candidates ``16 r`` to ``16 r + 15`` in beat order. A
candidate takes part when its weighted pT is non-zero, and we write ``pt``,
``eta`` and ``phi`` for the weighted pT, eta and phi fields of its word. Null
words never take part. Distances between two candidates are

- ``deta = eta_c - eta_s``
- ``dphi = phi_c - phi_s``, brought into -720 to 719 by adding or subtracting
  1440

and a candidate lies inside the cone of seed ``s`` when
``deta^2 + dphi^2 <= JET_CONE``.

The jets are found in 16 steps, ``k = 0`` to 15, and a candidate that takes
part is free until it joins a jet. At each step:

1. The head of region ``r`` is its first free candidate in beat order. The
   seed is the head with the highest pT, ties to the lower region. Because
   the sorter sends each region in descending pT, the seed is the free
   candidate with the highest pT.
2. When no region has a head, or the seed's pT is below JET_SEED, jet ``k`` and
   every later jet are null.
3. Otherwise every free candidate inside the cone of the seed joins jet ``k``,
   the seed included, and is no longer free.

After step 15 the jet overflow bit is set when a head with pT at or above
JET_SEED is left. An event with bit 32 in the TUSER of any candidate beat
finds no seed at all, so it sends 16 null jets and never sets the overflow
bit.

For jet ``k`` with seed ``s``, the sums run over its constituents, with
``deta`` and ``dphi`` taken against the seed as above:

- ``P = sum(pt)``, at most 29 bits
- ``E = sum(pt x deta)`` and ``F = sum(pt x dphi)``, signed, at most 38 bits
- ``N``, the number of constituents

A constituent lies inside the cone, and JET_CONE has 16 bits, so ``deta`` and
``dphi`` stay within -255 to 255. The axis offset is ``E / P`` and ``F / P``,
and we take the reciprocal of ``P`` from a table of 512 entries instead of
dividing. Let ``e`` be the bit position of the leading one of ``P`` and ``m``
the nine bits below it, filled with zeros below bit 0, so that
``m = floor(P x 2^9 / 2^e) - 512``. The table holds
``RECIP[m] = round(2^29 / (1025 + 2 m))``, the reciprocal at the middle of the
interval, which runs from 523,776 down to 262,272. Then

- ``offset_eta = floor((E x RECIP[m] + 2^(18 + e)) / 2^(19 + e))``, and
  ``offset_phi`` the same from ``F``
- jet eta is ``eta_s + offset_eta``, clamped to -1024 to 1023
- jet phi is ``phi_s + offset_phi``, brought into -720 to 719 by adding or
  subtracting 1440
- jet pT is ``floor(P / 64)``, clamped to 65535

and the saturated bit is set when the pT or the eta was clamped.

For example, take a seed of pT 10240 (40 GeV) at eta 100 and phi 715, and a
free candidate of pT 7680 at eta 90 and phi -705, with the default JET_CONE of
8403. The candidate has ``deta = -10`` and ``dphi = 20`` across the phi wrap,
so it joins. ``P = 17920``, ``E = -76800`` and ``F = 153600``. The leading one
of ``P`` is bit 14, ``m = 48`` and ``RECIP[48] = 478921``. The offsets are -4
(-4.29 exactly) and 9 (8.57 exactly), so the jet has pT 280 (70 GeV), eta 96,
phi ``715 + 9 - 1440 = -716`` and two constituents.

The reciprocal error of the table is below 2^-10 of the offset, well under
the rounding step for the offsets that a 0.4 cone gives. A double-precision
model of the same steps, with the same integer cone test and the exact
weighted mean, finds the same constituents and the same pT for every jet, and
its axis agrees with the fixed-point one within one unit of eta and of phi for
at least 99 % of the jets above 20 GeV. The object lane test measures this
agreement on its random events.

Tau builder
~~~~~~~~~~~

The object lane of output lane ``s`` also builds up to 8 hadronic taus on
the same 288 candidates, numbered and taking part as for the jets. A charged
candidate is a charged hadron or an electron (type 1 or 2), and its charge is
+1 when bit 45 of its word is 0 and -1 when it is 1. Distances, the phi wrap
and the 255 clip are those of the jet finder, and for a seed ``s`` a
candidate is

- in the signal cone when ``deta^2 + dphi^2 <= TAU_SIGNAL``
- in the strip when ``|deta| <= TAU_STRIP_ETA`` and ``|dphi| <= TAU_STRIP_PHI``
- in the isolation cone when ``deta^2 + dphi^2 <= TAU_ISO``

and a candidate with ``|deta|`` or ``|dphi|`` above 255 is in none of them.
The taus are found in 8 steps, ``k = 0`` to 7, with free bits of their own,
so a candidate can be a constituent of one jet and of one tau. A candidate
that takes part is free until it joins a tau. At each step:

1. The head of region ``r`` is its first free charged candidate in beat
   order. The seed is the head with the highest pT, ties to the lower
   region.
2. When no region has a head, or the seed's pT is below TAU_SEED, tau ``k``
   and every later tau are null.
3. Otherwise every free charged candidate in the signal cone of the seed
   becomes a prong, the seed included, and every free photon (type 5) in
   the strip becomes a strip photon. Both are constituents of tau ``k`` and
   are no longer free.
4. The isolation sum of tau ``k`` is the pT of every candidate of type 1, 2
   or 3 in the isolation cone that is not a constituent of tau ``k``, free or
   not.

After step 7 the tau overflow bit is set when a head with pT at or above
TAU_SEED is left. An event with bit 32 in the TUSER of any candidate beat
finds no seed at all, so it sends 8 null taus and never sets the overflow
bit.

For tau ``k`` with ``n`` prongs and ``m`` strip photons, ``P`` is the sum of
the pT of its prongs and strip photons, ``I`` its isolation sum (both at most
29 bits) and ``Q`` the sum of its prongs' charges. The tau word then holds

- pT ``floor(P / 64)``, clamped to 65535, with the saturated bit set when
  it was clamped
- the seed's eta and phi
- the decay mode: 1 for ``n = 1, m = 0``, 2 for ``n = 1, m > 0``, 3 for
  ``n = 2``, 4 for ``n = 3, m = 0``, 5 for ``n = 3, m > 0``, and 0 for any
  other ``n``
- ``n``, clamped to 15, and ``Q``, clamped to -8 to 7
- the isolation sum ``floor(I / 64)``, clamped to 8191
- the isolated bit, set when ``256 x I <= TAU_ISO_REL x P``

The isolation test runs on the full sums and never on a clamped pT. For
example, three prongs of 4095.75 GeV with 2343.75 GeV of muons in the
isolation cone are isolated at the default TAU_ISO_REL of 64 (``256 x I`` is
153.6 million and ``64 x P`` is 201.3 million), but would not be on a pT held
to 21 bits (134.2 million).

For example, with the default configuration take a seed of pT 5120 (20 GeV,
charge +1) at eta 100 and phi 715, a second charged hadron of pT 2560
(charge -1) at eta 110 and phi -712, a photon of pT 1280 at eta 103 and phi
700, and a muon of pT 768 at eta 140 and phi 690. The hadron has ``deta =
10`` and ``dphi = 13`` across the wrap, so ``dR^2 = 269`` and it is a prong.
The photon has ``deta = 3`` and ``dphi = -15`` and lies in the strip, and the
muon has ``dR^2 = 2225`` and counts in the isolation sum. So ``P = 8960``,
``I = 768`` and ``Q = 0``, and the tau has pT 140 (35 GeV), decay mode 3
(two prongs), charge 0, isolation sum 12 and the isolated bit set
(``196,608 <= 573,440``).

A double-precision model of the same steps with cones in radians (signal
cone ``sqrt(TAU_SIGNAL)``, isolation cone ``sqrt(TAU_ISO)`` and strip
half-widths in units of pi/720 rad, so only candidates on a boundary can
differ) agrees with the fixed-point taus: for at least 99 % of the taus above
20 GeV the decay mode and prong count are equal, and for at least 99 % the
pT is within 1 % and the isolation decision is equal. The tau accuracy test
measures this agreement at the default configuration and at one other
setting of every tau field.

Event flags
~~~~~~~~~~~

The link receivers raise the object-link flags (CRC, framing and id) and the
vertex flag. The regionizer raises the overrun and truncation flags, the spy
the playback flag and the collector the substitution flag.

Link receiver
~~~~~~~~~~~~~

Per object link and event the receiver starts armed at the event start and
applies, for a beat at cycle ``t``:

.. list-table::
   :header-rows: 1

   * - State
     - Beat
     - Action
   * - wait for header
     - marker ``0xA5``, TLAST low, ``t <= 7``
     - Header. Id or slot different from the event start sets the id flag.
       CRC starts. Go to body.
   * - wait for header
     - marker ``0xA5``, TLAST high, ``t <= 7``
     - Framing flag, close
   * - wait for header
     - marker ``0xA5``, ``t >= 8``
     - Late header. Framing flag, discard until close
   * - wait for header
     - other
     - Framing flag, keep waiting
   * - body
     - TLAST low, fewer than the limit forwarded
     - Object, forwarded with its position
   * - body
     - TLAST low, limit reached
     - Framing flag, discard until close
   * - body
     - TLAST high
     - Trailer. Wrong marker sets framing, wrong CRC sets the CRC flag. Close.
   * - discard
     - TLAST high
     - Close
   * - closed
     - any
     - Framing flag

A late header that carries TLAST closes the link at once. A link not closed
at cycle 32 closes then with the framing flag. Beats at cycles 32 to 34 set the
framing flag too. Later beats belong to no event, because the flags are
sampled at cycle 36 and a beat takes two cycles to reach the flag register.
The flags read zero after reset until an error is seen, and they are counted
per link.

The vertex receiver takes the first beat of the event window. TLAST low, a
CRC-8 error or an id mismatch flag the event, and so do a second beat, a beat
after cycle 31 or no beat at all. All of these set the vertex flag of the event
only. The link counters of the vertex link count them as CRC, id or framing
errors.

Event starts
~~~~~~~~~~~~

An event start carries the offset of the claiming header from the grid point,
so consecutive starts of one slot can lie 53 to 67 cycles apart while their
grid points on a steady grid are 60 apart. The sequencer accepts a start when
the newest event's age (cycles since its T0) plus the start's advance is at
least 60 plus its offset, and ignores it otherwise. Every start of the
distributor passes. A beat that reaches the instance before its event start
belongs to no event and is dropped. The lock rules are given in section Event
ids and the distributor of the Broome-PFC interface.

An early lock moves its slot's grid ``a`` cycles earlier (``a`` = 1 to 7), and
its start carries that advance. The events that the slot started on the late
grid keep their T0s, because an event whose region loads have begun cannot
move without putting two of its loads under 20 cycles apart. The newest of
them lies under 60 cycles before the new T0, so its loads would meet those of
the new event. A start that is accepted only thanks to its advance therefore
makes the newest held event give way. That event issues neither load strobes
(``load_start``) nor an output start (``out_start``), so nothing leaves the
instance for it and ``ev_flagged`` stays low. Its flag sample, close, report
and bank pops still run, so the regionizer stores rotate as usual, and its
context is released at its output cycle as for any event. The collector has
moved that event and sends a flagged null event in its place.

The spy keeps one playback flag per event in flight and pops it at each
event's output cycle. We give it ``out_retire`` for that, which pulses at the
output cycle of every event, whether it gave way or not. Popping on
``out_start`` would leave the flag of an event that gave way in the queue and
mark the wrong events as played from then on.

We keep the acceptance test free of an adder. The sequencer and the spy each
hold a row of 15 flags, set as the newest event's age passes 53 to 67, and the
start selects one of them by its offset less its advance. The sequencer reads
a second flag of the same row, selected by the offset alone, to tell a start
that gives way.

Microarchitecture
-----------------

Instance units
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Module
     - Count
     - Job
   * - ``brm_link_rx``
     - 20
     - Object link receiver
   * - ``brm_vtx_rx``
     - 1
     - Vertex receiver
   * - ``brm_event_seq``
     - 1
     - Windows, event contexts, stage strobes
   * - ``brm_regionizer``
     - 1
     - Filters, ingress queues, crosspoints, concentrators, stores
   * - ``brm_region_pipe``
     - 6
     - Load, linker, builder, weight, sorter, packer for three regions
   * - ``brm_inst_regs``
     - 1
     - Shadow and active configuration, counters
   * - ``brm_spy``
     - 1
     - Spy and playback memory

Strobes and resets
~~~~~~~~~~~~~~~~~~

No strobe of the schedule crosses from one unit into another without a
register. The unit that takes a strobe keeps a registered copy of it
(``brm_strobe_copy``), and the sender issues the strobe one cycle early. Every
cycle of the event schedule is therefore the cycle in which the strobe acts at
its unit. The largest copies drive about 2,000 pins:

.. list-table::
   :header-rows: 1

   * - Strobe
     - Pins
   * - Close, without copies
     - About 11,700, in the 54 stores
   * - Close, copy of one region output
     - At most 217
   * - Load strobe, copy of one pipeline (bank capture of the load stage)
     - 2,586 before synthesis, about 2,150 after it drops the 440 key bits
       that the load stage overwrites
   * - Bank pop, copy of one track region output (its closed-bank FIFO)
     - About 1,410

The sequencer's ports therefore run one cycle ahead of the schedule. In the
table, times are instance cycles from T0 and ``S`` is the cycle of the
accepted start (``T0 + s_evt_offset``). Every copy is one register level
behind the sequencer, so a unit sees each strobe one cycle after the time
given here. ``rx_start``, ``ev_event``, the three window ports and the
``ev_link_*`` ports are combinational and follow ``s_evt_valid``,
``s_evt_offset`` and the receiver flags within the cycle. The other outputs
leave from flops.

.. list-table::
   :header-rows: 1

   * - Sequencer port
     - Cycle at the sequencer
     - Copies
   * - ``rx_start``, ``ev_event``
     - ``S``, the accepted start itself
     - One per link receiver (20), one at the vertex receiver, one at the
       instance registers
   * - ``rx_win_hdr``
     - High from ``S`` to 7
     - One per link receiver
   * - ``rx_win_evt``
     - High from ``S`` to 31
     - One per link receiver, one at the vertex receiver
   * - ``rx_deadline``
     - 32
     - One per link receiver, one at the vertex receiver
   * - ``rx_id``, ``rx_slot``
     - From ``S + 1`` until the next start
     - None, held for the whole event
   * - ``ev_link_valid``, ``ev_link_crc``, ``ev_link_framing``, ``ev_link_id``
     - 36, carrying the receiver flags of that cycle
     - One at the instance registers
   * - ``rgn_close``
     - 87
     - One per region output (54) and the regionizer's report copy
   * - ``rpt_valid`` (input)
     - 88, registered inside the sequencer
     - The sequencer's own
   * - ``ev_overrun``
     - 89
     - One at the instance registers
   * - ``load_start``, ``load_slot``, ``load_ctx``, ``load_epoch``,
       ``load_zpv``, ``load_zpv_valid``
     - ``88 + 20 j`` for region slot ``j``
     - One per region pipeline (6)
   * - ``load_pop[j]``
     - ``88 + 20 j``
     - One per region output of the six regions of slot ``j`` (18 per bit)
   * - ``out_start``, ``out_ctx``, ``out_id``, ``out_flags``
     - 246, except for an event that gave way
     - One per region pipeline (6)
   * - ``out_retire``
     - 246
     - One at the spy
   * - ``ev_flagged``
     - 246
     - One at the instance registers, which also drives ``m_flagged_event``

The receiver flags (``rx_err_*``, ``vtx_*``) are sampled at 36, and
``rpt_overrun`` and ``rpt_truncated`` at 89. Other unit ports follow from the
copies. The regionizer takes ``close`` and ``s_bank_pop`` one cycle ahead of
the cycle they act in, its ``rpt_valid`` leads ``rpt_overrun`` and
``rpt_drops`` by one cycle, and its ``rst_n`` acts one cycle late, like the
instance's. The spy's ``m_out_playback`` shows the played flag of the oldest
event in flight in every cycle (zero with none in flight), so the pipelines
can register it with their copy of ``out_start``. The spy pops the flag with
its copy of ``out_retire``. The instance registers take a second copy of the
reset on ``link_rst_n`` for the LINK_ERR counters.

``s_bank_pop`` and ``rpt_overrun`` are driven by flops with no logic between
the flop and the regionizer's boundary. The sequencer decodes the bank pops
itself into ``load_pop``, one flop per slot that is high in the cycle of an
event's load of slot ``j``, with ``load_start`` high and ``load_slot`` equal
to ``j`` unless the event gave way, and the instance only wires
``load_pop[j]`` to ``s_bank_pop`` of regions ``3p + j``. Inside the
regionizer, each store sends out the next value of its overrun flag rather
than the flag, and every region registers the OR of its three next values in a
flop that drives ``rpt_overrun``. That flop has no reset, like the store
flags, so ``rpt_overrun`` holds the OR of the flags in every cycle and is
still sampled at 89. For example, a track store that is force-closed by the
close copy at 88 sets its flag at 89, and the region's ``rpt_overrun`` rises
in the same cycle.

The reset request of an instance (its ``rst_n`` port, driven by the chip top
without a register) is registered once per unit by ``brm_reset_copy``, whose
flop has no reset. Every unit is in reset one cycle after the request, and
every strobe copy is reset by the copy of its unit. Yosys merges flops with
equal inputs inside one module even when they are marked keep, so every copy
is an instance of its own, and the full-size synthesis keeps them apart
because it keeps the hierarchy. Reset pins are the flops with ``rst_n`` as their
synchronous reset after ``proc`` and ``opt_dff`` in Yosys, counted per unit.

.. list-table::
   :header-rows: 1

   * - Unit
     - Copies
     - Reset pins per copy
   * - ``brm_event_seq``
     - 1
     - 186
   * - ``brm_spy``
     - 1
     - 156
   * - ``brm_inst_regs``
     - 2
     - 1,902 (drain counter, EVENTS, FLAGGED, OVERRUNS, TRUNC and the strobe
       copy) and 2,016 (LINK_ERR)
   * - ``brm_vtx_rx``
     - 1
     - 18
   * - ``brm_link_rx``
     - 20
     - 46
   * - ``brm_ingress``
     - 20
     - 90
   * - ``brm_region_out``
     - 54
     - 75 for tracks, 55 for clusters, 35 for muons
   * - Regionizer report strobe
     - 1
     - 1
   * - ``brm_region_pipe``
     - 6
     - 332

Regionized object
~~~~~~~~~~~~~~~~~

Inside the regionizer and in the stores an object is 58 bits wide.

.. list-table::
   :header-rows: 1

   * - Bits
     - Contents
   * - 46:0
     - Bits 46:0 of the link word
   * - 51:47
     - Position in its packet
   * - 56:52
     - Link
   * - 57
     - Core bit in the region

A store bank holds its entries in rank order from entry 0, with a count per
type.

Receiver to regionizer
~~~~~~~~~~~~~~~~~~~~~~

Each receiver drives at most one item a cycle: an object (``m_obj_valid``,
``m_obj_data[46:0]``, ``m_obj_pos[4:0]``) or its close marker (``m_eoe``). The
close marker follows the last object of the event and is sent exactly once per
event.

Regionizer
~~~~~~~~~~

The regionizer follows the knockout switch's filter, concentrator and shared
buffer per region output ("Dynamic interconnection networks: the crossbar
switch", section IV, Knockout switch), with small crosspoint buffers and
credit backpressure in between in place of a central scheduler and speedup
("Buffered crossbar (CICQ) switches", overview, section Outline).

Each link's filter computes the region mask and the core region. The object
waits in the link's ingress queue, which holds two events. Each cycle the
dispatcher sends the head to every region left in its mask for which it holds a
credit, and pops the head once the mask is empty. The close marker is sent to
all 18 crosspoints of the link against credits in the same way. Every
crosspoint is a FIFO of four entries with one credit counter in the dispatcher,
returned when the concentrator pops the entry.

Per region and type, the concentrator takes up to four heads of the current
event a cycle (two for muons), one per crosspoint, round-robin from a pointer
that moves past the last crosspoint served. A marker at a head is popped at
once and uses no selection slot. A cycle that passes over a waiting object
spends all its selections ahead of it and moves the pointer past them, so an
object at the head of a crosspoint that has not yet popped its marker is taken
within ``ceil(crosspoints / selections)`` cycles, counting the cycle it reaches
the head. That is 3 cycles for tracks (12 / 4), 2 for clusters (6 / 4) and 1
for muons (2 / 2). The region's event completes when every crosspoint has
popped its marker and the last selected object is in the store. In the cycle
the last marker pops, crosspoints that finished earlier already offer the next
event's objects.

The store (``brm_trunc_store``) keeps the ranked top of the event. A bundle
of up to four objects (two for muons) is registered as it arrives and merged
into the ranked list in the next cycle. The objects of the bundle are ranked
among themselves before the register, and the register keeps those compare
results with the objects. In the merge cycle every new object is compared with
every list entry, its rank is counted, and each list place selects the entry
or new object of its new rank.

The list count, the bank hand-over, the overrun decision and the late drops
are decided in the arrival cycle. The list register therefore runs one bundle
behind the count, and a hand-over takes the merge output, which is the list
with every bundle before it. A bundle that arrives with the completion belongs
to the next event and is merged into an empty list. None of this shows at the
store's ports, which behave cycle for cycle as if the merge took place in the
arrival cycle.

We register the bundle to split the store's longest path, which runs from the
bundle input through the compares and the rank count into the list register
and does not close in the unit layout once the input budget is taken off the
cycle. The cost is one bundle register per store (232 flops for a track or
cluster store and 116 for a muon store), and beside it the ranks within the
bundle, its valid bits and the list count (21 and 7 flops).

A completed event's list moves to one of two closed banks, and the list
restarts empty. At the close, the oldest closed bank is reported and waits for
its load. If the event has not completed, the list is force-closed, the event
is flagged as an overrun, and its later objects are dropped. Each of them is
added to the region's TRUNC counter of its type a few cycles after it arrives.
They are not part of any close report, so they never set an event's
truncation flag.

Region pipeline
~~~~~~~~~~~~~~~

The load stage copies the region's bank and computes the region-local phi of
every entry. From here on an entry's index in rank order replaces its key, so
the load stage writes local phi (10 bits, signed) into the key field (bits
56:47). A region token ``{epoch, context, slot}`` (6 bits) travels with the
data from stage to stage, and a one-cycle start strobe marks the first cycle
of every output register's contents. Configuration comes from the two active
banks, and every stage picks the bank by the epoch parity of the region it is
working on, so an event never sees a configuration swap.

The linker has 32 distance lanes. It issues the four muons against the 24
tracks in four cycles and the 24 tracks against the 16 clusters, two tracks a
cycle, in twelve. Minimum trees keep the lower index on ties.

The sorter ranks keys of weighted pT and inverted candidate index. It holds
one bitonic sort of 16, pipelined two layers a cycle, and the 40 candidates
pass it as three groups of 16 (the last one half empty) at cycles ``S``,
``S + 1`` and ``S + 4``. The last four layers of that sort form a bitonic
merge. At ``S + 6`` we feed them the half-cleaner of groups 0 and 1, which
keeps the top 16 of the two, and at ``S + 9`` the half-cleaner of that result
and group 2. The top 16 keys are ready at ``S + 11``. The records are then
fetched by candidate index, two a cycle from ``S + 12`` to ``S + 19``, and the
output register loads all 16 at ``S + 19``.

The packer keeps an output ring of four regions per stream. It formats each
region's 16 sorted candidates into words at its write time and sends the
event's three regions in the output window. The event sequencer gives the
packer the epoch parity and context of the event at its output start, and for
each slot the packer looks at the newest region written for that slot. The
region is sent only if its token equals ``{epoch, context, slot}`` of the
event and it has not been sent before. In every other case the slot leaves as
16 null words, so a region that never reached the packer is never replaced by
an older one of the same slot. For example, if region slot 1 of the event in
context 3 is lost, the slot-1 region of context 2 may still be in the ring
with the same epoch parity, and slot 1 still goes out as null words. A region
is marked as sent when it matches, even in a flagged event. The ring holds the
last four regions written, and a reset empties it.

Pile-up weight engine
~~~~~~~~~~~~~~~~~~~~~

The weight stage (``brm_pu_weight``) has 24 distance lanes, one per charged
candidate. In the start cycle every lane squares its candidate's pT, and in the
next it normalizes the square. A lane whose candidate is not a valid primary
charged one gets a zero mantissa, so all its terms are zero. The 16 neutrals
are broadcast to every lane, neutral ``n`` in cycle ``S + n``, so the 384
pairs take 16 of the 20 cycles.

A pair goes through seven lane stages: differences, squares, ``d2`` with the
cone test, normalization of ``d2``, reciprocal, product and alignment shift. A
lane clamps its term at ``2^48 - 1``, which does not change the saturated sum
because no term is negative. A carry-save tree of seven 3:2 levels sums the 24
terms in two cycles, and a third cycle adds the last pair and saturates. The
back end then takes six stages: normalization of the sum, log and octave term
less the band origin, table position, weight table pair, interpolation, and
weighted pT, which lands in the neutral's result slot. Neutral ``n`` is done
at the end of ``S + n + 15``, so the last one is ready a cycle before the
output register loads at ``S + 31``.

We rearrange two steps so that each takes one multiply-add. The reciprocal is
computed as ``((RT[i] << 12) + 2047 - RD[i] * g) >> 12`` and the interpolated
weight as ``(W[t] * (8192 - f) + W[t+1] * f + 4096) >> 13``. Both are equal to
the forms in the algorithm. The back end reads two table entries per neutral
from the active bank, and the candidate records are copied in cycle
``S + 19``, the last of the input window.

Configuration
~~~~~~~~~~~~~

``brm_inst_regs`` holds the shadow registers and two active banks. On COMMIT it
waits until 304 cycles have passed since its previous epoch change, copies the
shadow into the bank of the other parity, makes that parity current for new
events and acknowledges. Events carry the parity they started with. The drain
counter is cleared by the datapath reset, so an instance in reset acknowledges
at once. The commit state belongs to the APB reset.

Spy and playback memory
~~~~~~~~~~~~~~~~~~~~~~~

``brm_spy`` sits between the instance ports and the 21 receivers. It keeps
its own copy of the sequencer's start rule, advance included, so it knows T0
and the row of the current cycle (cycles since T0) without waiting for the
sequencer. The memory is six ``fakeram7_64x256`` macros behind ``brm_ram_sp``,
read and written a whole row at a time (6 x 256 bits, of which 1,386 are used)
with one shared address.

A capture writes the live row in every cycle from the accepted start to row
59. A start that comes ``n`` cycles after T0 is written to row ``n``, and the
rows before it are zeroed in the ``n`` cycles after the window, so the memory
never mixes two events. The event id of the start goes to SPY_RECORDED_ID.

A start with an advance is accepted from row 53 of the event before it, so it
can meet a running capture or playback. The capture then stops in the start
cycle and zeroes the rows from that cycle's row to row 59 and after them rows
0 to ``n - 1``, in the capture finishing state, so the memory again holds one
event. Rows 60 to 63 belong to software and are left alone. A playback ends
in the start cycle, which already takes the live links, and the spy goes idle
with SPY_PLAY_LEFT unchanged. Both set done. The new event is neither captured
nor played, because the spy is not armed for it.

A playback reads one row ahead. The macro read takes a cycle, and the start
offset ``n`` is only known in the start cycle, so the row of the start cycle
must be at hand before the start. Arming reads rows 1 to 7 into seven flop
copies (1,386 bits each) and then row 0 onto the macro outputs, eight cycles in
all, and the PLAY write is answered after them. In the start cycle the
receivers take row 0 from the macro or row ``n`` from its copy, selected by
``s_evt_offset``, and the macro reads row ``n + 1``. Every later cycle reads
the next row, and row 59 reads row 0 again for the next armed event. The copies
are not written again until the next PLAY, because a playback never writes the
memory. While a played event runs, the receivers take the memory rows instead
of the ports, and the live beats are counted a cycle late into SPY_DISCARDED.

We spend the 9,702 flops because a start comes late whenever the earliest
header of the lane is missing, and without them that event would lose the row
of its start cycle. The copies are the larger part of the unit. In
``make synth`` on an earlier tree, ``brm_spy`` came to 64,068 cells with them
and to 14,844 without. Predicting the grid from the previous start is cheaper,
but it fails for the first event after a reset.

We check a played event against the id it was recorded with rather than
rewriting the headers, because the CRC-32 of every packet and the CRC-8 of the
vertex word cover the id. The spy keeps a played bit for the newest event and
hands SPY_RECORDED_ID to the receivers in place of the start id while it is
set. The sequencer context keeps the live id, so the output, the collector's
match and the distributor's id sequence see the live id. A played bit per
event in flight (eight entries, pushed at each start and popped at the output
start) adds TUSER bit 40 to the event flags. A model of a played event is the
stored rows as link beats, the live start offset, and the recorded id as the
start id. Its output carries the live id and bit 40.

The register bus reaches the memory only while the spy is idle, and commands
start only from idle, so the single port never sees two users. A SPY_DATA
access reads the row of the word in the cycle after the strobe, and a write
merges the enabled bytes into that word and writes the row back in the next
cycle. The answer follows one cycle later.

The link count is the parameter ``N_LINKS`` (21 by default, the last one
being the vertex link). A row holds the link words first and then one TVALID
and one TLAST word, in as many macros as these fill, so the macros, the flop
copies and the beat count follow from the link count. Fewer links are used
only to lay the unit out at reduced size, and ``brm_spy.small`` has 5 links on
two macros, with TVALID in word 10, TLAST in word 11, words 12 to 15 zero after
a capture and PSLVERR for a SPY_DATA access to word 16 or above.

Object lane
~~~~~~~~~~~

``brm_top`` holds six ``brm_object_lane`` units after the collector. Lane
``s`` reads the collector's output registers of lane ``s`` and the jet and tau
configuration exported by instance ``s``, and drives ``m_axis_jet_*[s]``,
``m_axis_tau_*[s]`` and two one-cycle overflow events to the CSR block.
Everything in the lane runs on a fixed schedule counted from ``J``, the cycle
in which candidate beat 0 of the event is at the lane's input, which is
``G + 253`` for grid point ``G``. An event is recognized by the TVALID of
stream 0 after a cycle without it or after a TLAST, and the six streams are
beat-aligned, so the lane follows stream 0 for beats and TLAST and reads all
six for data and flags.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Unit
     - Work
   * - ``J``
     - capture
     - Beat 0. The event takes the next bank, its id from stream 0 and the
       jet and tau configuration of the parity in TUSER bit 41.
   * - ``J`` to ``J + 47``
     - capture
     - One row of six candidates per beat is shifted into the bank, and the
       TUSER flags of every beat are ORed.
   * - ``J + 49``
     - capture, jet cone, tau cone
     - The bank is complete and frozen. Both cone units take the event's
       context and find the region heads of the full bank, and the tau cone
       loads its own free bits.
   * - ``J + 50``
     - jet cone, tau cone
     - 18-way maxima, seeds of jet step 0 and tau step 0
   * - ``J + 51 + 3k`` to ``J + 53 + 3k``
     - jet cone
     - Jet step ``k``: distances to the seed, then squares, cone compare,
       join and the new region heads, then the 18-way maximum that gives
       the seed of step ``k + 1``
   * - ``J + 51 + 6k`` to ``J + 56 + 6k``
     - tau cone, tau sum
     - Tau step ``k``: distances of each half, the three tests of each half,
       the new free bits, the region heads and the maximum that gives the
       seed of step ``k + 1``. The sum unit reduces the masks of each half.
   * - ``J + 98``
     - jet cone, tau cone
     - The maxima after jet step 15 and tau step 7 decide the overflow bits.
       This is the last cycle in which the bank is frozen.
   * - ``J + 99``
     - jet cone, capture, jet sum
     - The 16 seeds and the event's context go to the jet sum unit, and the
       bank starts to shift its rows out, one row of six candidates per
       cycle, to ``J + 146``
   * - ``J + 108``
     - tau sum, tau output
     - The 8 tau records are copied in parallel to the tau output unit
   * - ``J + 110`` to ``J + 117``
     - tau output
     - Tau beats 0 to 7. The tau overflow event goes to the CSR block with
       beat 0.
   * - ``J + 156``
     - jet sum
     - The 16 sums are copied in parallel to the jet output unit
   * - ``J + 172`` to ``J + 187``
     - jet output
     - Jet beats 0 to 15. The jet overflow event goes to the CSR block with
       beat 0.

Capture. ``brm_object_capture`` holds two banks of 288 candidates, and
events take them in turn. A candidate keeps its weighted pT (20 bits), eta,
phi, type (3 bits), charge bit, a free bit and its jet index (4 bits). A null
word is stored as not free. Each bank is a shift register of 48 rows of six,
so row ``t`` of stream ``p`` sits in a fixed place once the capture is
complete, and the 288 jet cone lanes and 144 tau cone lanes see the
candidates they need at once. A bank holds its event from capture through
the cone steps to the sum feed. Events are at least 60 cycles apart, so a
bank is captured into again at least 120 cycles after its previous capture
began, by which time its sum feed has run for at least 21 cycles. The new
rows then enter at the head as the old ones leave at the tail, and both use
the one shift per cycle. A bank is in exactly one of four states, idle,
capture, cone or sum, and a bank in the sum state that starts a capture goes
to the capture state while its remaining old rows shift out. Each bank keeps
its own event id, flags, jet configuration and tau configuration, because up
to three events are in a lane at once.

Jet cone. ``brm_jet_cone`` has 288 lanes that read the bank in its cone
steps through one 2:1 select per field. A lane computes ``deta`` and the
wrapped ``dphi`` to the seed, and a candidate with either above 255 in
magnitude is outside every cone, so the squares need only eight bits. The
step's joins are written back to the bank as cleared free bits and the jet
index ``k``. Each region's head is a priority pick over its 16 free bits,
which is enough because the region arrives in descending pT. The 18-way
maximum of the head pT values, ties to the lower region, is a tree of five
levels. A flagged event is given no seed. The 16 seeds (found bit, eta, phi)
leave with the event to the sum, so the next event's cone steps never
overwrite a seed that a sum still reads.

Jet sum. ``brm_jet_sum`` takes the six candidates of a feed row per cycle.
Each of its six lanes picks its candidate's seed by jet index from the
event's own seed list, forms ``deta`` and ``dphi`` again, and the products
``pt x deta`` and ``pt x dphi`` (12 multipliers of 20 by 9 bits). Every jet
adds the contributions of the lanes whose index names it. The sums, counts,
seeds and context are copied in parallel to the output unit at ``J + 156``,
before the next event's feed can begin at ``J + 159``.

Jet output. ``brm_jet_out`` takes one jet per cycle through the leading-one
detect, the reciprocal table (``rtl/brm_jet_recip.vh``, written by
``rtl/brm_jet_recip.py``), the two offset products, the clamp, the phi wrap
and the word format, and sends the 16 beats from ``J + 172``. An event holds
the output unit for 32 cycles at most, well within the 60-cycle spacing.

Tau cone. ``brm_tau_cone`` has 144 lanes, and each reads one candidate of
the first half (0 to 143) and then one of the second half (144 to 287)
through a 2:1 half select. The unit keeps its own 288 free bits, loaded at
``J + 49`` with the bank's free bits, which are then those of the non-null
candidates because no jet has joined yet. A tau step takes six cycles from
``S = J + 51 + 6k``:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - ``S``
     - The seed of step ``k`` is held. The lanes register ``|deta|``,
       ``|dphi|`` after the wrap, the clip and the type of the first half.
   * - ``S + 1``
     - The same for the second half. The first half's squares, the signal,
       isolation and strip tests and the type rules give its prong, strip
       and isolation masks.
   * - ``S + 2``
     - The second half's masks. The first half's masks go to the sum unit,
       and its prongs and strip photons leave the free bits.
   * - ``S + 3``
     - The second half's masks go to the sum unit and its constituents leave
       the free bits.
   * - ``S + 4``
     - Region heads, a priority pick over each region's free charged
       candidates
   * - ``S + 5``
     - 18-way maximum of the heads, ties to the lower region, which gives
       the seed of step ``k + 1`` in ``S + 6``

The lanes read the bank last in ``J + 94`` and the region heads in
``J + 97``, both inside the frozen window. The maximum
at the end of step 7 (``J + 98``) decides the overflow bit, and the event's
id, flags, TAU_ISO_REL and overflow bit go to the sum unit with it. A
flagged event is given no seed.

Tau sum. ``brm_tau_sum`` reads the pT and charge bits of the half named by
the masks through a 2:1 half select of its own, in ``S + 2`` and ``S + 3``,
while the bank is still frozen. Pipelined reduction trees over the 144
lanes give the half's prong pT, strip pT and isolation pT (masked sums) and
its prong count, strip count and count of negative prongs, and the two
halves are added into the step's record (found bit, seed eta and phi,
``P``, ``I``, ``n``, ``m`` and ``Q``). Each tree is a ``brm_add_tree`` of
four-input adders with one registered level per cycle, so the 144 lanes take
four levels. The trees are outside the step loop, so their depth sets only
when the record is complete. The record of step 7 is complete in ``J + 103``,
and the next event's record 0 is written in ``J + 121`` at the earliest, so
the records stand still around the copy at ``J + 108``. The unit takes its
stage count from the tree depth and its hand-off from the schedule, and its
elaboration fails for a lane count whose trees would break either bound.

Tau output. ``brm_tau_out`` copies the 8 records and the context in parallel
at ``J + 108`` and sends one tau per cycle from ``J + 110`` through the
decay mode, the clamps, the isolation product (one multiply of 8 by 29 bits)
and the word format. Its beats have left by ``J + 117``, before the next
event's copy at ``J + 168`` at the earliest.

The lane follows the chip ``rst_n`` as the collector does. Every control
flop is reset, and the banks, seeds, free bits, records and sums are data
registers, loaded before they are read.

The lane has four budgets. The last jet beat must leave no later than 480
cycles after the grid point (the schedule above gives 440), a jet step takes
at most three cycles and a tau step at most six at 2.5 ns, every tau bank
read falls inside the frozen window, and the jet units and the tau units
should each stay under 250,000 cells per lane after synthesis.

Chip level
~~~~~~~~~~

The distributor registers the 126 input links, detects headers, claims a lane
for a slot, steers it to the slot's instance for the event window and issues
the event start with the offset from the grid point. It adds three register
stages, and it tells the collector about each started event (slot, id and
offset). A header is a beat with the marker on an object link outside a
packet. A packet ends with its TLAST beat or with the lane's 32-cycle frame,
so a lost trailer cannot hide the link's next header.

The slots judge a lane's headers one cycle after the lane has detected them
and opened their packets. When the lane then neither carries an event nor
wins a slot, its headers are discarded, and the lane takes back the packets
and the frame that they opened. It does this in the same cycle through a
bypass from the slot's grant into its header detection, so the link's next
word with the marker is seen as a header even when it follows at once. This
path, from the slot's grant through the lane's open mask into its header
detection, is the distributor's longest.

Each slot holds its lock state, a fresh bit, a suspect bit and a record of
the 20 object links, with a seen bit, a timed bit and a 3-bit count per link.
The lanes register, per slot, the mask of object links whose header names
that slot, and the slot ORs into its record the mask of the lane it claims or
holds, starting again at each lock. A link seen for the first time inside a
header window takes the slot's count then, or 0 at a lock, and is marked
timed. The record sees a header in the cycle after it was judged, so the
early-lock test of the next beat already includes it. A lock sets the fresh
bit, and a claim that is not a lock clears it, as does a record with two or
more links, found by a test of the record against itself less one. The slot
compares every timed link's count with its own count once per cycle and
masks each lane's header links with the result, which gives one mismatch bit
per lane beside the request logic. A mismatch on the lane the slot holds or
claims sets the suspect bit, and a lock or an on-time claim clears it. A late
claim locks again when the slot is fresh or suspect or its granted lane shows
a mismatch. A locked slot also locks early to a header with its next id in
the 7 cycles before its header window, on a lane that carries no event, when
one of the lane's links naming the slot is missing from the record. The test
is an AND of the lane's mask with the inverted record and an OR over the 20
bits, which runs beside the id compare. The start of an early lock carries an
advance of 60 less the slot's cycle count, of which three bits suffice, and
every other start carries zero. Each slot keeps the next id in a register
loaded at grid point + 52, so the early header's id compare runs from flops
beside the request logic. The rules are given in section Event ids and the
distributor of the Broome-PFC interface.

The collector schedules the event's first beat at its fixed time. It forwards
the instance's beats when the instance starts the event with the scheduled id,
and otherwise sends 48 substituted null beats with bits 32 and 38 set. It adds
two register stages. The id check runs on every beat of every stream. The
input register stage compares each incoming id twice, with the id of the event
due next for a beat 0 and with the id of the event in progress for any later
beat, and the stage after it picks the result. The check therefore costs no
extra stage, and no compare sits behind a select of the schedule queue. A
stream that stops or changes its id sends null beats to the end of the event.

Every schedule push also compacts the lane's queue, in the cycle of the push.
Each entry takes its rank ``r`` from the write pointer (1 for the newest
queued entry), and entries of rank 1 to 4 compare the gap from their due cycle
to the new event's with ``60 r``. An entry under it is loaded with the new due
less ``60 r``. This costs one subtractor and one compare per entry. No more
than four entries are ever queued ahead of a new event, because a due lies 248
cycles after its grid point and the grid points of a slot's starts lie at
least 53 cycles apart. A head that is popped in the cycle of the push is never
read again, so its move does not matter. The instance keeps the old T0 of a
moved event, so its beats come the advance after the moved due, or not at all
for the event that gave way, and the event is substituted as any other.

These late beats are expected, so they must not count in ORDER_ERRORS. Each
queue entry carries a moved bit, set when a push moves it and cleared when the
entry is written. When a moved entry comes due, the lane drops the order check
of its beat 0 and holds off the check for a rising stream for that cycle and
the 7 after it with a 3-bit down-counter, which covers the largest advance. A
rise after that still counts, and so does an id change in an event that is
forwarded.

The lane's beat counter runs on past beat 47 and holds at 59, which tells the
cycles since the last beat 0 without another counter. An event that comes due
under 60 cycles after the last beat 0 is skipped. It sends no beat and counts
in SUBSTITUTED in the cycle in which its beat 0 was due. Only a moved event
can come due that early, so the order checks are held off for it as above.

The collector is built from six output lanes (``brm_tm_collect_lane``), one
per instance, the way the distributor is built from its input lanes and
slots. A lane holds the schedule queue of its slot, the id checks, the output
registers and its substitution and order-error events. The lanes share only
a free-running 9-bit time base, against which the queued due cycles are
compared, and two ``brm_tm_pulses`` merge the events of the six lanes into
one pulse per event for the chip counters.

``brm_csr`` is the APB4 slave. It forwards configuration writes to all six
instances, reads configuration back from instance 0, and reaches each
instance's registers through its register bus. It waits for the instance's
answer, so a register that needs more cycles, such as the spy's memory window,
simply adds wait states.
