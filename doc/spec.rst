Broome-PFC specification
========================

Broome-PFC correlates tracks, calorimeter clusters and muons of one collider
event into particle-flow candidates for a Level-1 trigger. The chip holds six
instances behind a time-multiplex distributor and collector. Events arrive every
10 cycles, the distributor hands each to the instance of its slot, so every
instance sees one event every 60 cycles, and the collector returns each event on
its slot's output lane exactly 300 cycles after its first input word.

Inside an instance, 20 link receivers check and forward objects, the
regionizer sorts them into 18 overlapping eta-phi regions through a 20 x 18
crosspoint crossbar, and six region pipelines build candidates for three
regions each. The regionizer is the only elastic part. Everything after it runs
on a fixed schedule counted from the event's grid point, so we never stall a
link and never wait for data.

Word formats, port timing and registers are in ``doc/interface.rst``. This
document gives the design and the rules a model needs on top of that.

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
     - Event window. A link not closed by 31 closes at 32.
   * - 36
     - Receiver flags are sampled into the event context
   * - 87
     - Latest last store write of the regionizer within the link limits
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
weight 32 and sorter 20. The load stage's four cycles and the weight stage's 32
are sized for vertex association and the pile-up weight engine.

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

Weights
~~~~~~~

Vertex association and the pile-up weight engine are not built yet. Every
candidate gets weight 512 (1.0). The weighted pT is
``(pt x weight + 4) >> 3``, so with weight 1.0 it is ``64 x pt``.

Sorter and output
~~~~~~~~~~~~~~~~~

A candidate is eligible when it is core in its region and its weighted pT is
non-zero. The sorter ranks eligible candidates by weighted pT, ties to the
lower candidate index, and sends the first 16. A flagged event (TUSER bit 32)
sends only null words.

Event flags
~~~~~~~~~~~

Object-link flags (CRC, framing, id) and the vertex flag come from the link
receivers, overrun and truncation from the regionizer, substitution from the
collector.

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
     - Late header: framing flag, discard until close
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
grid points are exactly 60 apart. The instance therefore accepts a start when
its grid point is at least 60 cycles after the previous accepted one, and
ignores it otherwise. A beat that reaches the instance before its event start
belongs to no event and is dropped. This can only happen to an event whose
earliest header is missing, which is flagged anyway.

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

Regionized object
~~~~~~~~~~~~~~~~~

Inside the regionizer and in the stores an object is 58 bits: bits 46:0 are
bits 46:0 of its link word, 51:47 its position, 56:52 its link and 57 its core
bit in the region. A store bank holds its entries in rank order from entry 0,
with a count per type.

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
(the overview of buffered crossbar (CICQ) switches, its outline section).

Each link's filter computes the region mask and the core region. The object
waits in the link's ingress queue, which holds two events. Each cycle the
dispatcher sends the head to every region left in its mask for which it holds a
credit, and pops the head once the mask is empty. The close marker is sent to
all 18 crosspoints of the link against credits in the same way. Every
crosspoint is a FIFO of four entries with one credit counter in the dispatcher,
returned when the concentrator pops the entry.

Per region and type, the concentrator takes up to four heads of the current
event a cycle (two for muons), one per crosspoint, round-robin from a pointer
that moves past the last crosspoint served. A marker at a head is popped at once
and uses no selection slot. The region's event completes when every crosspoint
has popped its marker and the last selected object is in the store. In the cycle
the last marker pops, crosspoints that finished earlier already offer the next
event's objects.

The store keeps the ranked top of the event. A bundle of up to four objects is
merged into the ranked list in one cycle: every new object is compared with
every stored entry, and each entry takes the object of its new rank. A
completed event's list moves to one of two closed banks, and the list restarts
empty. At the close, the oldest closed bank is reported and waits for its load.
If the event has not completed, the list is force-closed, the event is flagged
as an overrun, and its later objects are dropped.

Region pipeline
~~~~~~~~~~~~~~~

The load stage copies the region's bank and computes the region-local phi of
every entry. From here on an entry's index in rank order replaces its key, so
the load stage writes local phi (10 bits, signed) into the key field (bits
56:47). A region token ``{epoch, context, slot}`` (6 bits) travels with the
data from stage to stage, and a one-cycle start strobe marks the first cycle of every
output register's contents. Configuration comes from the two active banks, and
every stage picks the bank by the epoch parity of the region it is working on,
so an event never sees a configuration swap.

The linker has 32 distance lanes. It issues the four muons against the 24
tracks in four cycles and the 24 tracks against the 16 clusters, two tracks a
cycle, in twelve. Minimum trees keep the lower index on ties.

The sorter ranks keys of weighted pT and inverted candidate index. It is a
bitonic network on 64 places (40 candidates and 24 empty), applied two layers a
cycle: four groups of 16 are sorted, the top 16 of two pairs of groups are
kept by a half-cleaner and sorted again, and a last half-cleaner and sort leave
the top 16.

The packer keeps an output ring of four regions per stream. It formats each
region's 16 sorted candidates into words at its write time and sends the
event's three regions in the output window.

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
its own copy of the sequencer's start rule, so it knows T0 and the row of the
current cycle (cycles since T0) without waiting for the sequencer. The memory
is six ``fakeram7_64x256`` macros behind ``brm_ram_sp``, read and written a
whole row at a time (6 x 256 bits, of which 1,386 are used) with one shared
address. Rows, words and registers are given in ``doc/interface.rst``.

A capture writes the live row in every cycle from the accepted start to row
59. A start that comes ``n`` cycles after T0 is written to row ``n``, and the
rows before it are zeroed in the ``n`` cycles after the window, so the memory
never mixes two events. The event id of the start goes to SPY_RECORDED_ID.

A playback reads one row ahead. Arming reads row 0, so the row of a start on
its grid point is already on the macro outputs in the start cycle, and every
later cycle reads the next row. Row 59 reads row 0 again for the next armed
event. A late start (``n`` > 0) cannot have row ``n`` in time, so that cycle is
played with TVALID low. While a played event runs, the receivers take the
memory rows instead of the ports, and the live beats are counted a cycle late
into SPY_DISCARDED.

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

Chip level
~~~~~~~~~~

The distributor registers the 126 input links, detects headers, claims a lane
for a slot, steers it to the slot's instance for the event window and issues
the event start with the offset from the grid point. It adds three register
stages. It tells the collector about each started event (slot, id, offset).
The collector schedules the event's first beat at its fixed time, forwards the
instance's beats when the instance starts the event with the scheduled id, and
otherwise sends 48 substituted null beats with bits 32 and 38 set. It adds two
register stages.

``brm_csr`` is the APB4 slave. It forwards configuration writes to all six
instances, reads configuration back from instance 0, and reaches each
instance's registers through its register bus. It waits for the instance's
answer, so a register that needs more cycles, such as the spy's memory window,
simply adds wait states.
