Epoch protocol
==============

Each node keeps an active set and a pending set. A set holds an epoch, the
frame length and the node's own field (mode, mask reload, bit offset and
width, with mode off when the CONFIG packet had no record for the node). The
active set also has a retired flag. After reset neither set is valid, so every
DATA packet is stale until the first layout has been applied. The decisions
below depend only on the order of beats in the stream, which every node sees
identically, so the nodes cannot disagree about the layout of a frame.

A set's source is the top bit of its epoch (header bit 28): 0 for a layout
sent in the stream and 1 for a layout launched from the registers. The two
sources share the one active set and the one pending set of a node.

.. list-table:: Events at a node
   :header-rows: 1

   * - Event
     - Action
   * - CONFIG packet, CRC beat with ``cfg_ok`` set, epoch differs from the
       active epoch (or no active set)
     - the packet's set becomes pending, replacing any earlier pending set of
       either source
   * - CONFIG packet, CRC beat with ``cfg_ok`` set, epoch equals the active
       epoch (retired or not)
     - loss of the packet's source, configuration epoch error
   * - CONFIG packet, CRC beat with ``cfg_ok`` clear (rejected by the
       ingress)
     - loss of the packet's source (the ingress has raised the configuration
       error)
   * - SYNC beat with ``resync`` set
     - loss of the stream source
   * - SYNC beat with ``resync`` clear
     - nothing changes
   * - DATA header, epoch equals the pending epoch and frame length equals the
       pending frame length
     - verdict apply: the pending set becomes the active set at this header,
       replacing the active set whether retired or not, the pending set
       becomes invalid, and the packet is processed with the new layout
   * - DATA header, epoch equals the epoch of an active set that is not
       retired (and not the pending one), frame length equals the active frame
       length
     - verdict active: the packet is processed
   * - DATA header whose epoch selects the pending set or an active set that
       is not retired, but whose frame length differs from that set's
     - verdict stale, layout mismatch flag
   * - DATA header with any other epoch, including the epoch of a retired
       set
     - verdict stale
   * - DATA packet with verdict stale
     - no extract, no insert, no shift word, stale flag. The egress drops the
       whole packet.

The source of a CONFIG packet is given by its ``launched`` flag, which equals
epoch bit 28 in every accepted packet. A packet from the bus with bit 28 set
is rejected by the ingress and is a loss of the stream source.

Applying a set costs no bubble. The gap between the last frame of one layout
and the first frame of the next is the CRC word of the last frame and the next
packet's header.

Node 0 writes its verdict into the DATA header's tag. Every later node computes
its own verdict, acts on it, and compares it with the tag. A difference raises
the disagreement error. It cannot happen in correct operation and is tested by
fault injection.

Losses
------

A CONFIG packet that is not committed, and a search for SYNC, leave the intent
of a source unknown. The lost packet may have been meant to replace the
pending set, or to bring back the active epoch of a source whose epoch counter
wraps. A loss of a source therefore acts on that source's sets only:

* A pending set of the source becomes invalid.
* An active set of the source that is not yet retired is retired.
* A set of the other source is left as it is, active or pending.

Every node learns of a loss at the same beat of the stream. The ingress tags
it in stream order, with ``cfg_ok`` clear on the CRC beat of a rejected
CONFIG packet and with ``resync`` on the SYNC beat that ends a search (see
Stream and packets, Internal beats). The nodes decide a CONFIG packet with the
active epoch themselves, from the same state. A search follows a header error
of any packet and every bus reset, so a header error in a CONFIG or DATA
packet is a loss of the stream source when the search ends. The SYNC that ends
the search after a bus reset finds both sets invalid. The register source
loses a layout only through a launched CONFIG packet that the content check
rejects, because the ingress refuses a launch while a set is pending or with
the active epoch (see Bus port, Launched packets).

A retired set keeps every field, the node's mode included. Its core stays
active for the tile controller, so the tile stays isolated, the core slice
keeps its state, nothing is restored and no end marker is sent. No DATA header
matches it. A CONFIG packet with the retired epoch is not committed, as with
any active epoch. The next applied set replaces the retired one, and joining,
leaving and the restart of a core are judged against the retired set's mode
and mask reload exactly as for an active set. To resume, a source sends a
CONFIG packet with an epoch other than the retired one and then its DATA.

A pending set that is dropped was never applied. When it named a core that the
active set has off, the tile controller restores the tile it had prepared.

Software sees node 0's sets in the ``EPOCH`` register, whose ``ACTIVE_RETIRED``
bit is set while the active set is retired. A loss that drops node 0's pending
set or retires its active set raises the layout lost event, which sets ``ERR``
bit 11 (``LAYOUT_LOST``) and, when enabled, the interrupt. A loss that finds
nothing to drop or retire raises no event. DATA packets that meet a retired set
are stale, so they set ``ERR`` bit 4 and are counted in ``STALE_CNT``.

Joining and leaving
-------------------

A core is newly active at a DATA header with verdict apply when its mode in the
new active set is not off and it was off in the old one. Its tile controller starts the drain and isolation handshakes
as soon as a pending set names the core, so the permit is normally granted
before the DATA header arrives. Stage A of the node holds the applying header
until the tile controller has granted or refused the permit for the core's
current test request. A grant or refusal that is still high from the core's
previous test does not count, as when the core joins again while its tile is
still being released, and the header then waits until the controller has
restored the tile and answered the new request (see Core slice, Tile-controller
outputs). Every node holds at the same header, because the header passes the
nodes in order, so the layout still changes at the same frame for all nodes.

A refused core is off for the whole epoch. Its node passes its field bits
unchanged, the core's refused error and sticky fail flag are set, and the
core's compare result is never a pass.

When a set that turns the core off becomes active, the node sends an end marker
behind the core's last shift word. The core slice then drains (see the core
slice section) and the tile controller restores the tile. The stream's claim
on the core lasts until the slice has drained, so when a pending set names the
core again before that, the test request never falls. The tile then stays
isolated, is not reset, and the next test runs under the same permit.

A core that stays active with the same mode and mask reload keeps its word
count and its test across the layout change. A change of mode or of mask
reload restarts its pattern count at the first word of the new layout.

A core whose test ended with an error (a capture timeout) takes every shift
word that reaches it at one per cycle and returns a zero out word for each,
until a layout turns it off.
