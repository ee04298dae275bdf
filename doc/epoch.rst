Epoch protocol
==============

Each node keeps an active set and a pending set. A set holds an epoch, the
frame length and the node's own field (mode, mask reload, bit offset and
width, with mode off when the CONFIG packet had no record for the node). After
reset neither set is valid, so every DATA packet is stale until the first
layout has been applied. The decisions below depend only on the order of beats
in the stream, which every node sees identically, so the nodes cannot disagree
about the layout of a frame.

.. list-table:: Events at a node
   :header-rows: 1

   * - Event
     - Action
   * - CONFIG packet, CRC beat, packet accepted by the ingress, epoch differs
       from the active epoch (or no active set)
     - the packet's set becomes pending, replacing any earlier pending set
   * - CONFIG packet, CRC beat, packet accepted, epoch equals the active epoch
     - nothing changes, configuration epoch error
   * - CONFIG packet rejected by the ingress
     - nothing changes (the ingress has raised the configuration error)
   * - DATA header, epoch equals the pending epoch and frame length equals the
       pending frame length
     - verdict apply: the pending set becomes the active set at this header,
       the pending set becomes invalid, and the packet is processed with the
       new layout
   * - DATA header, epoch equals the active epoch (and not the pending one) and
       frame length equals the active frame length
     - verdict active: the packet is processed
   * - DATA header whose epoch selects a set but whose frame length differs
       from that set's
     - verdict stale, layout mismatch flag
   * - DATA header with any other epoch
     - verdict stale
   * - DATA packet with verdict stale
     - no extract, no insert, no shift word, stale flag. The egress drops the
       whole packet.

Applying a set costs no bubble. The gap between the last frame of one layout
and the first frame of the next is the CRC word of the last frame and the next
packet's header.

Node 0 writes its verdict into the DATA header's tag. Every later node computes
its own verdict, acts on it, and compares it with the tag. A difference raises
the disagreement error. It cannot happen in correct operation and is tested by
fault injection.

Joining and leaving
-------------------

A core is newly active at a DATA header with verdict apply when its mode in the
new active set is not off and it was off in the old one. Its tile controller starts the drain and isolation handshakes
as soon as a pending set names the core, so the permit is normally granted
before the DATA header arrives. Stage A of the node holds the applying header
until the tile controller has granted or refused the permit. Every node holds
at the same header, because the header passes the nodes in order, so the
layout still changes at the same frame for all nodes.

A refused core is off for the whole epoch. Its node passes its field bits
unchanged, the core's refused error and sticky fail flag are set, and the
core's compare result is never a pass.

When a set that turns the core off becomes active, the node sends an end marker
behind the core's last shift word. The core slice then drains (see the core
slice section) and the tile controller restores the tile.

A core that stays active with the same mode and mask reload keeps its word
count and its test across the layout change. A change of mode or of mask
reload restarts its pattern count at the first word of the new layout.

A core whose test ended with an error (a capture timeout) takes every shift
word that reaches it at one per cycle and returns a zero out word for each,
until a layout turns it off.
