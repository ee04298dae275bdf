Protocol models
===============

Two protocols of the block are checked by explicit-state model checking before
and beside their RTL: the epoch protocol that keeps the nodes' layouts in step,
and the four-phase handshakes of the tile controller. Each is a small Murphi
model in ``dv/murphi`` at the smallest size at which requests collide. A
message that a state does not expect is an error in both models.

``make model`` runs them outside CI with ``dv/murphi/run.sh``, which translates
each model with Rumur, compiles the verifier with ``cc -O2 -mcx16`` and runs it
in ``build/model``. ``CPN_MODEL_JOBS`` (2 by default) sets how many models are
compiled at once and how many threads a verifier uses. The script then runs one variant per check, each of which
restores a rule that the models showed to be unsafe or removes one guard, and
requires every variant to fail with its own message. A missing tool, a model
that does not translate or compile, an edit that no longer applies and a
variant that passes all fail the target.

Epoch model
-----------

The model is the stream path at its smallest: one stream source, the register
launch, the ingress, two nodes and the egress.

.. list-table:: Contents of the epoch model
   :header-rows: 1

   * - Part
     - Modelled as
   * - stream source
     - sends SYNC, CONFIG and DATA packets with any epoch, layout and frame
       length, a good or bad CRC word and a good or corrupted header
   * - packets
     - a CONFIG packet is its header, which carries the records, and its CRC
       word. A DATA packet is its header and 0 or 1 frames, and a frame is one
       beat.
   * - epochs
     - 0 and 1 from the stream, 2 (the source bit alone) from the registers, so
       stream epochs wrap after two layouts
   * - layouts
     - A (frame length 1, both cores on) and B (frame length 2, core 0 on)
   * - ingress
     - SYNC search, header errors, CONFIG acceptance (a stream CONFIG with the
       source bit set is rejected), insertion of launched packets at a packet
       boundary, and its copy of the nodes' epoch rules
   * - register launch
     - LAUNCH with the staged epoch and layout, with or without the empty DATA
       packet, with content that passes or fails the content check, and
       staging writes while a launch is outstanding
   * - nodes
     - staged, pending and active sets, the retired flag of the active set,
       losses by source, verdicts, the permit hold at a DATA header that makes
       the core newly active, with grant or refusal, and the verdict written by
       node 0 and compared by node 1
   * - links
     - one beat between the ingress and node 0 and one between the nodes
   * - egress
     - packet filter on the first beat of each packet
   * - resets
     - a bus reset at any point, which clears everything but the source

.. list-table:: Checks of the epoch model
   :header-rows: 1

   * - Check
     - Kind
   * - nodes agree on the layout sets whenever the link between them is empty
     - invariant
   * - node verdicts differ
     - error at node 1
   * - a DATA packet is processed only under the layout that its source last
       sent for its epoch, and otherwise is stale
     - error at node 0
   * - a launched layout never replaces a pending layout of the stream
     - error at every node
   * - a launched CONFIG that the ingress inserted and accepted is committed
       at every node
     - error at every node
   * - a launched CONFIG carries the staging values found by LAUNCH
     - error at the ingress
   * - the ingress copy of the pending set equals node 0's when no beat is
       between them
     - invariant
   * - every beat arrives where its packet expects it
     - error at each node and at the egress
   * - every launch is answered, and the stream drains
     - liveness, checked in states where no more resets will come

The data check uses an observer that records, for each stream epoch, the layout
of the last CONFIG packet that the source sent with it, whether or not the
packet arrived. Node 0 compares with it when it processes the DATA header. The
source cannot send a word while a beat waits in front of node 0, so the
observer still holds the packet's own view at that moment. Launched epochs have
no observer.

Deadlock detection of the verifier is off in both models, because a model with
no more input legitimately comes to rest. Progress is checked by the liveness
properties instead, each of which must be reachable from every state. Resets
would satisfy them trivially, so an observer can end resets for good at any
point and the properties are required only after that.

Decisions of the epoch model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The loss rules are part of the design (see Epoch protocol, Losses, and Bus
port, Tracker), and the model follows them as built in the nodes and the
ingress tracker. Each fails the model when it is left out.

.. list-table:: Design rules checked by variants
   :header-rows: 1

   * - Rule
     - Variant that fails without it
   * - A CONFIG packet that is not committed (CRC or content failure at the
       ingress, or an accepted packet with the active epoch), and the SYNC word
       that ends a search, drop the pending set of the same source, at the
       nodes and in the ingress tracker.
     - ``pending_kept_on_loss``
   * - The same events retire the active set of the same source. A retired set
       keeps its cores active and their tiles isolated, but no DATA header
       matches it. The next applied set replaces it.
     - ``active_kept_on_loss``

The rules below are not in the Epoch protocol section or are stated
differently there. The model checks the design with them, and each one marked
with a variant fails without it.

.. list-table:: Rules assumed by the epoch model
   :header-rows: 1

   * - Rule
     - Variant that fails without it
   * - LAUNCH is decided when the ingress reaches a packet boundary, not when
       the register is written. It is refused when the ingress's copy holds a
       pending set, and LAUNCH status reports that decision.
     - ``launch_check_at_write``
   * - LAUNCH is also refused when its epoch equals the active epoch, so a
       launched CONFIG that was accepted is always committed.
     - ``launch_on_active_epoch``
   * - The ingress keeps the nodes' rules for the active epoch and the pending
       epoch and frame length exactly, over every packet it has forwarded,
       including the frame-length check and the loss rule above.
     - ``ingress_first_form``
   * - Staging writes are refused while a launch is outstanding.
     - ``staging_open_in_launch``
   * - The launched CONFIG and its empty DATA packet are inserted back to back,
       with no stream packet between them.
     - none
   * - A stream DATA packet may carry a launched epoch and is then processed
       under the launched layout (an in-field scheduler streaming under a
       layout set by software).
     - none
   * - A stream CONFIG replaces a launched pending set, as it replaces any
       pending set. The launch was already reported accepted, and the change is
       seen in the ``EPOCH`` register.
     - none

As in the design, the source of a set is the top bit of its epoch. A SYNC word
and a CONFIG packet from the bus belong to the stream, and a launched CONFIG
to the registers. The loss rules act only on sets of that source, so a header
error in the stream leaves a launched layout in force, and a launched CONFIG
that fails the content check leaves the stream's layouts in force.

The model also fixes these points of abstraction. The skid buffers between
stages are one-beat links, which is the smallest size at which node 0 runs
ahead of node 1. Permit refusal is drawn only at node 1, whose core joins and
leaves. Staging writes between launches are folded into the LAUNCH write
because only the values that LAUNCH finds matter.

What the epoch model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* Lanes, width changes and word assembly. A word is one step.
* A SYNC code inside payload while the ingress searches, and a corrupted header
  that passes its check code.
* DATA frame CRC failures, which do not touch the epoch rules.
* Frame contents, field positions and shift words. A frame is one beat and a
  layout is its frame length and which cores are on.
* More than two nodes, and more than two layouts.
* A second launched epoch. A second launch is refused until a stream layout has
  been applied, so launched layouts replacing each other are not explored, and
  a launch that fails the content check never finds a launched set to drop or
  retire. The
  first version with two launched epochs reached 9.1 million states in about
  four minutes and was cut down.
* Pattern counts, end markers and the core slice behind the node.
* Which staging content is illegal (a launch is only good or bad), register
  reads and the APB crossing.

Tile-control model
------------------

The model holds one tile controller with its four handshakes, the far sides of
those handshakes and the core slice's sequencer as seen by the controller.

.. list-table:: Contents of the tile-control model
   :header-rows: 1

   * - Part
     - Modelled as
   * - tile controller
     - the controller states (idle, drain, isolate, granted, quiesce, tile
       reset rise and fall, unisolate, undrain) and a start state after its
       reset, the request rules of the four-phase handshake, refusal, and the
       capture handshake
   * - synchronizers
     - each side sees the other's level after any delay, in order
   * - fabric, power controller, OCC
     - four-phase slaves: take a request, acknowledge it, release when the
       request falls. Isolation and drain hold while the acknowledge is high,
       the tile reset is applied and the two capture pulses are given when the
       acknowledge rises.
   * - sequencer
     - idle, scan, fall, capture and error, with the capture request, scan
       enable and the end marker, and the test request of the slice
   * - scan enable port
     - scan enable ANDed with the permit and the synchronized isolation
       acknowledge
   * - timeouts
     - a drain, isolation or OCC wait can expire at any time
   * - resets
     - the bus reset alone and the tile-control reset alone at any point, the
       second with the tiles' own reset, which ends at any later time

.. list-table:: Checks of the tile-control model
   :header-rows: 1

   * - Check
     - Kind
   * - isolation holds while scan enable is up at the port
     - invariant
   * - the permit is granted only to a drained and isolated tile
     - invariant
   * - a request is never raised while its acknowledge is high
     - error at the controller
   * - a request is never dropped before its acknowledge
     - error at the far side
   * - a capture completes only on an acknowledge to its own request
     - error at the controller
   * - the OCC pulses only an isolated tile, and a tile reset reaches only an
       isolated tile with the OCC idle
     - error at the far side
   * - a permit is never granted to a test that is already under way
     - error at the controller
   * - the capture request is answered, the OCC handshake completes, and the
       tile is released once no layout names the core
     - liveness, checked in states where no more resets or layouts will come

Decisions of the tile-control model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table:: Rules assumed by the tile-control model
   :header-rows: 1

   * - Rule
     - Variant that fails without it
   * - The synchronized acknowledges read high from the tile-control reset until
       the synchronizers have refilled, and the controller leaves its start
       state only on refilled values.
     - ``ack_not_refilled``
   * - ``occ_req_o`` is gated by the synchronized isolation acknowledge only.
       It rises only with the permit, and once raised it is held until the OCC
       acknowledges, whatever the permit does.
     - ``occ_gated_by_permit``
   * - ``tile_ctl_rst_ni`` clears ``scan_en_o`` and ``shift_o`` at once, like
       the requests.
     - ``port_kept_in_tile_reset``
   * - After its reset the controller refuses every test request until it has
       seen the request low.
     - ``grant_after_reset``
   * - A capture request that finds no permit is answered at once with a
       capture error.
     - ``capture_unanswered``
   * - After its own reset the controller requests no tile reset. It waits
       until every acknowledge has fallen and goes idle.
     - ``restore_after_own_reset``
   * - A timeout only flags. The request stays up until its acknowledge.
     - ``drop_before_ack``

The model assumes the following of the parts outside the block. The fabric and
the power controller are not reset by ``tile_ctl_rst_ni``, see the requests
fall at once, abandon a request they have not yet acknowledged, and keep an
acknowledge that is already high until they see the request low. The OCC
belongs to the tile and is reset with it. The tile-control reset is asserted
with the tiles' own reset, and the isolation and scan checks do not apply
while the tile is in reset. The controller samples the test request and the
capture request every cycle, so a low level is always seen before the next
layout or pattern raises it again.

What the tile-control model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* Cycle timing and the settle counts. The slice's test request includes its
  scan state, so the wait for scan enable to be low before the restore never
  decides anything in the model.
* Timeouts during the restore, which only flag, and the refusal of new tests
  while a restore is stuck.
* More than one tile, LBIST ownership, and far sides that acknowledge without a
  request.

Results
-------

Measured with ``make model`` (``CPN_MODEL_JOBS`` at 2) on an 8-core machine
shared with other jobs. The wall times vary with the load.

.. list-table:: Model runs
   :header-rows: 1

   * - Model
     - States
     - Rules fired
     - Wall time
     - Result
   * - epoch
     - 3,553,612
     - 25,379,822
     - 106 s
     - no error, all cover points hit
   * - tile control
     - 6,412
     - 37,372
     - under 1 s
     - no error, all cover points hit
   * - 26 variants
     -
     -
     - about 12 min for the whole target, most of it compiling
     - each fails with its own message

Counterexamples and tests
-------------------------

Each counterexample below was found by the model with the rule in question
left out. The test that reproduces it at the top level is listed beside it.

.. list-table:: Epoch counterexamples
   :header-rows: 1

   * - Counterexample
     - Test
     - Stimulus
     - Expected
   * - A LAUNCH written while a stream CONFIG is still arriving finds no
       pending set. The launched CONFIG follows the stream CONFIG and replaces
       its pending set, and the tester's DATA packet is stale.
     - ``epoch_launch_races_config``
     - CONFIG E1 at 8-bit width. LAUNCH written after its header has entered
       the ingress and before its CRC word. Then DATA E1.
     - LAUNCH refused with a configuration error, DATA E1 processed under the
       tester's layout, no stale event.
   * - A second LAUNCH with the active launched epoch is inserted and then
       rejected by the nodes, while its status reads accepted.
     - ``epoch_launch_active_epoch``
     - LAUNCH with epoch L and the empty DATA packet, then LAUNCH again with
       epoch L.
     - second LAUNCH refused, active layout unchanged, no configuration epoch
       event.
   * - An ingress copy that clears the pending set at any DATA header with the
       pending epoch loses step with the nodes when the frame length differs,
       so a LAUNCH is accepted over the tester's pending layout.
     - ``epoch_launch_after_mismatch``
     - CONFIG E1 with frame length 84, DATA E1 with frame length 83, LAUNCH,
       DATA E1 with frame length 84.
     - layout mismatch and stale events, LAUNCH refused, the last DATA
       processed under the tester's layout.
   * - A pending layout survives the loss of the CONFIG that was meant to
       replace it (header error then SYNC, or a bad CRC word), and the next
       DATA packet is processed under the old layout.
     - ``epoch_lost_replacement``
     - CONFIG E1 with layout A, CONFIG E1 with layout B and a bad CRC word,
       DATA E1. Repeat with the second header corrupted and a SYNC before the
       DATA packet.
     - configuration reject (or header) error, DATA E1 stale and discarded,
       no field bit shifted, ``EPOCH.PENDING_VALID`` clear.
   * - With epochs alternating correctly, two CONFIG packets lost in a row
       bring the source back to the active epoch, and its DATA packet is
       processed under the old active layout. The same follows when a CONFIG
       with the active epoch is rejected for its epoch.
     - ``epoch_lost_wraps_active``
     - active E0 with layout A, CONFIG E1 with a bad CRC word, DATA E1,
       CONFIG E0 with layout B and a bad CRC word, DATA E0. Repeat with the
       last CONFIG good.
     - every DATA packet after the first rejected CONFIG stale until a new
       layout is applied, no field bit shifted.
   * - A staging write during an outstanding launch changes the launched
       packet.
     - ``epoch_staging_during_launch``
     - LAUNCH, then a staging write before the packet is inserted.
     - write refused with PSLVERR, launched layout equal to the staging values
       at LAUNCH.

.. list-table:: Tile-control counterexamples
   :header-rows: 1

   * - Counterexample
     - Test
     - Stimulus
     - Expected
   * - After a tile-control reset with the drain acknowledge still high, a
       controller that trusts its reset synchronizer value raises drain again
       on the stale acknowledge.
     - ``tile_reset_alone_stale_ack``
     - ``tile_ctl_rst_ni`` pulse while granted, fabric and power controller
       slow to drop their acknowledges.
     - no request rises until its acknowledge has been seen low, no grant on
       the old acknowledges.
   * - With ``occ_req_o`` gated by the permit, a bus reset in a capture window
       drops the permit and the OCC request before its acknowledge.
     - ``tile_bus_reset_in_capture``
     - ``rst_ni`` pulse at every cycle of a capture window, then a new test.
     - ``occ_req_o`` high until ``occ_ack_i``, then low, no tile reset request
       before both are low, next test normal.
   * - A tile-control reset while shifting drops isolation at once, but scan
       enable follows a cycle or more later, so the power controller can
       release isolation under scan enable.
     - ``tile_reset_alone_in_shift``
     - ``tile_ctl_rst_ni`` asserted while shift pulses run, power controller
       answering with the shortest delay.
     - ``scan_en_o`` and ``shift_o`` low from the edge where ``iso_req_o``
       falls.
   * - After a tile-control reset in mid-test the controller restores the tile
       and grants the permit again, and the slice goes on with its pattern on a
       tile that was reset.
     - ``tile_reset_alone_mid_test``
     - ``tile_ctl_rst_ni`` pulse in the middle of a pattern, test layout kept.
     - ``REFUSED`` set, no grant until the layout turns the core off, compare
       result not a pass.
   * - With that refusal, the next capture request gets no answer, the slice
       never drains, and the end marker waits for ever.
     - ``tile_reset_alone_before_capture``
     - as above, with the pattern reaching its capture after the reset, then
       a layout that turns the core off.
     - capture error, zero responses, stream continues, slice idle and tile
       released after the layout change.
   * - After a tile-control reset with the isolation acknowledge high, the
       restore sequence asks for a tile reset while the power controller
       already releases isolation, so the reset can reach a running tile.
     - ``tile_reset_alone_no_restore``
     - ``tile_ctl_rst_ni`` pulse while granted, tiles' reset released early.
     - no ``tile_rst_req_o`` after the reset, controller idle once every
       acknowledge is low.

The remaining variants remove one guard of the design or bend one node, and
show that the check named in their message can fire: ``node_one_takes_reuse``,
``node_one_ignores_length``, ``launch_inside_packet``,
``launch_inside_packet_egress``, ``launch_waits`` and ``stream_stuck`` in the
epoch model, ``occ_raised_on_ack``, ``occ_stale_ack``,
``quiesce_during_capture``, ``occ_ungated``, ``grant_on_request``,
``occ_request_kept``, ``unisolate_stuck`` and ``drop_before_ack`` in the
tile-control model. The framing checks of the nodes and the egress are shown to
fire by two of them, not one by one.
