Known issues
============

Each item names a failing test, a missed target or a feature not yet built, with its reason. An item for a test starts with the test name as literal text (for example ``top_smoke_c2``), and the regression runner reports that test's failure here rather than as a new failure.

Failing tests
-------------

No test of the regression list fails at present.

Features not yet complete
-------------------------

* The 16-tile measurements of the payload share and the reconfiguration gap
  have no result yet (see the verification section for their tests).
* Line and branch coverage, formal proofs and the layout flow are not run.

Weaknesses found by the protocol models
---------------------------------------

The epoch model (see the protocol models section) passes only under rules
that the design does not have yet. These are open:

* A replacement CONFIG that is lost (bad CRC, or a header error followed by
  SYNC) leaves the earlier pending layout in force, so the next DATA packet is
  shifted under a layout the source meant to replace.
* Two rejected CONFIG packets in a row can bring a source that alternates
  epochs back to the active epoch, and its DATA is then shifted under the old
  layout. The same happens when a CONFIG with the active epoch is rejected.
* A register launch must be refused when its epoch equals the active epoch,
  and the ingress's copy of the pending state must follow exactly the nodes'
  rules, frame-length mismatch included.
