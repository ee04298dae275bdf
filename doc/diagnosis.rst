Diagnosis
=========

Each core slice keeps a first-fail log of its compare-mode test. The log
holds the first 4 failing shift cycles with their pattern number, shift index,
compacted bits and mismatch bits, and a counter counts every failing shift
cycle. Software reads both through the core's register window and clears them
with one pulse. A failing shift cycle is a compare-mode shift word whose
mismatch bits (see the Per-core bit streams document) are not all zero.

The log sits behind the compactor's compare stage and sees every word of the
core in word order, three cycles after the sequencer takes it.

Pattern number
--------------

The slice numbers the patterns of a stream test from 0. The number returns to
0 at the first pattern of a test, which is the first word after the core
becomes active, after a change of its mode or mask reload setting, and after an
end marker or a bus-domain reset. It increases by one after the 32nd shift word
of each pattern. The number logged with a failing cycle is that of the pattern
whose shift word carried the cycle.

Because the response to pattern ``n`` is unloaded during the shift words of
pattern ``n + 1``, a failure in the capture of pattern ``n`` is logged with
pattern number ``n + 1``. The number is 16 bits wide and wraps after 65,535.

Log and count
-------------

.. list-table:: Log entry (``diag_entry_t``)
   :header-rows: 1

   * - Field
     - Width
     - Content
   * - ``pattern``
     - 16
     - pattern number
   * - ``shift``
     - 5
     - shift word index within the pattern, 0 to 31
   * - ``compacted``
     - 8
     - compacted bits of the shift word
   * - ``mismatch``
     - 8
     - mismatch bits of the shift word, never zero in a filled entry

.. list-table:: Diagnosis ports of the core slice
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``diag_o``
     - out
     - 4 entries
     - the log, entry 0 first. An entry at or past ``diag_entries_o`` reads
       zero.
   * - ``diag_entries_o``
     - out
     - 3
     - filled entries, 0 to 4
   * - ``diag_fail_count_o``
     - out
     - 16
     - failing shift cycles, saturating at 65,535
   * - ``diag_clear_i``
     - in
     - 1
     - one-cycle pulse that empties the log and zeroes the count

Entries fill in order. A failing cycle is written into entry
``diag_entries_o`` while fewer than 4 entries are filled, and a filled entry
does not change until a clear. Every failing cycle adds one to the count,
whether it is logged or not. The log and count change in the cycle after the
failing word reaches the compare stage, at the same time as ``fail_o``.

A clear in the same cycle as a failing cycle leaves that cycle as entry 0 and
a count of 1, so no failure is lost to a clear.

The log does not restart by itself at a new test. It keeps the failures of
earlier tests until software clears it, and a test's own failures follow them
while entries remain. Software should clear the log before it starts a test
whose failures it wants to read. The pattern number, by contrast, restarts
with every test.

Stream-mode shift words, mask and init words, LBIST shifts and the zero
responses of a core in error are never logged or counted. A refused core sets
``fail_o`` but leaves the log and count unchanged. A bus-domain reset empties
the log and zeroes the count.

Assertions
----------

.. list-table:: Concurrent checks of the log
   :header-rows: 1

   * - Check
     - Property
   * - ``DiagEntryInOrder``
     - entry ``i`` is written only when ``i`` entries are filled
   * - ``DiagEntryHeld``
     - a filled entry holds until a clear
   * - ``DiagEntryEmpty``
     - an entry that is not filled reads zero
   * - ``DiagCountBound``, ``DiagCountStep``
     - at most 4 entries, and at most one more per cycle
   * - ``DiagEntriesWithinCount``
     - never more entries than counted failures
   * - ``DiagFailIsSample``
     - a failing cycle is a shift word at the compare stage
