Known issues
============

Each item names a failing test, a missed target or a feature not yet built, with its reason. An item for a test starts with the test name as literal text (for example ``top_smoke_c2``), and the regression runner reports that test's failure here rather than as a new failure.

No issue is listed.
