Plaster-WUS mutants
===================

The mutants are deliberate test bugs: 30 one-line RTL faults, each applied
to a copy of the tree and never to the product, to show that the tests
notice a wrong line. ``dv/mutants/draw.py`` drew the lines once with ``shuf``
across the units, half in control logic and half in data logic, and picked
each line's fault from a fixed list of operators. The table
``dv/mutants/mutants.tsv`` keeps every mutant as its file, line, old text,
new text, the check that catches it and, where it is waived, the reason. A
row leaves the table only if its line is gone or it no longer builds, and a
later draw only adds rows.

Running the mutants
-------------------

You run every mutant of the units listed in ``dv/mutants/enabled.txt`` with
``make mutants``. For each row, ``dv/mutants/run.py`` copies ``rtl``, ``dv``,
``syn``, ``sw`` and the ``Makefile`` into ``build/mutants/<id>``, replaces
the line (found by its text when it has moved), checks that the copy still
builds with a Verilator lint of the whole design, and then runs the row's
check in the copy. The check is one of these:

.. list-table::
   :header-rows: 1

   * - Check
     - Verdict
   * - a make target, such as ``test-crc_check``
     - killed when the target fails, by a failing check or the testbench's
       cycle watchdog
   * - ``equiv:<module>``
     - equivalent when Yosys's equivalence passes prove the mutated module
       equal to the original, cycle for cycle

A build error and a wall-clock time-out are never counted as a kill. The run
ends with ``N passed, N failed``, where a mutant passes when it is killed or
proved equivalent. A survivor fails the run unless it carries a waiver (at
most two) or is listed in ``dv/mutants/known_survivors.txt``, which makes it
a known issue.

The equivalence check (``dv/mutants/equiv.py``) reads the original and the
mutated module with the whole file list, flattens both and matches their
signals by name. It then proves every matched signal of the mutant equal to
the original from the matched signals around it, looking two cycles back
(``equiv_simple``), and proves what is left by induction
(``equiv_induct``). It reads the RTL as Yosys does. A write to an index past
the end of a vector is dropped, as the language reference requires. A read
past the end gives an undefined value, and undefined values are modelled,
so a mutant is shown equivalent only where the original's value is itself
undefined or the undefined value cannot reach a matched signal. Run on its own for
M16, the check proved all 3,079 matched signals of ``plw_crc_check`` in 11
minutes on the shared machine (5 minutes of processor time).

Results
-------

The decoder's restructure removed the lines of M18, M19 and M21, so their
rows left the table, and a later draw added M31, M32 and M33 on lines of the
restructured decoder (data logic, as the three removed rows were). Rows whose
line had only moved keep their text with the new line number. M12's line, an
``if`` on the reset of the abort and error-clear pulses, was first run
against ``test-top-registers``, which never aborts, so its row now names
``test-top-abort``.

``make mutants`` builds each mutant's testbench without module inlining and
through a compiler cache that a build of the unmodified tree fills first, so
a mutant recompiles little more than its own module. It ran all 30 rows in
12 minutes 47 seconds with four jobs on the eight-core machine, most of it
the equivalence check of M16. The run ended with 22 mutants killed, M16
proved equivalent, M01 and M26 waived, and M28, M29, M30 and M33 listed as
known survivors. M12 was then run alone against ``test-top-abort`` and is
killed.

Surviving lines
---------------

These mutants survived the tests that the table first named. Each is now
killed by a test, proved equivalent, waived or listed as a known survivor.

.. list-table::
   :header-rows: 1

   * - Mutant
     - Unit
     - Fault
     - Result
   * - M01
     - candidate generator
     - CORESET index compare ``<`` made ``<=``
     - waived, see the table
   * - M05
     - CRC check
     - decoded bit ready when the interleaver entry is loaded in the same
       cycle
     - killed by ``test-crc_check``, whose starved trials offer the decoded
       bits before the interleaver table has loaded
   * - M16
     - CRC check
     - final check loop runs to RNTI entry 8
     - proved equivalent (``equiv:plw_crc_check``), because the extra pass
       only writes past the end of the pass vector
   * - M22
     - register block
     - candidate count check loop runs to level 5
     - killed by ``test-top-registers``, whose commit of a set with RNTI
       entries 0 and 3 is refused by the mutant
   * - M26
     - skip controller
     - summary item defaults to ones
     - waived, see the table
   * - M28
     - skip controller
     - release-only trial defaults to ones
     - known survivor
   * - M12
     - register block
     - abort and error-clear pulses held in reset
     - killed by ``test-top-abort``
   * - M29, M30, M33
     - list decoder
     - see ``dv/mutants/known_survivors.txt``
     - known survivors

M22 is killed in Verilator only because Verilator reads the out-of-range
candidate count from the next field of the search space word, the low four
bits of the RNTI mask. A four-state simulator would read an undefined value,
and the ``if`` would not fire.
