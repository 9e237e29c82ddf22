Mutation table
==============

The rows below are deliberate bugs that you plant in the tests' copy of the
RTL, one line at a time, to check that the regression notices them. They are
never applied to the design itself. Each row names the unit, the file and line,
the original text, the changed text and the test module that should fail on it.

You draw the rows with ``scripts/mutants.py draw``. It picks the lines with
``shuf``, seeded by the committed file ``scripts/mutants.seed``, half in
control logic and half in the datapath, and applies one operator from a fixed
list to each line. The operators swap ``==`` and ``!=``, ``<`` and ``<=``,
``+`` and ``-``, ``&`` and ``|``, invert a condition, move a constant by one,
flip a bit of a reset value or drop an inversion.

You run the rows with ``make mutants``. For each row the script copies
``rtl/`` to ``build/mutants/<ID>/``, applies the change, checks that the copy
still builds and runs the named test on it. The result column then reads
killed, survived or no-build. A build error or a wall-clock time-out does not
count as a kill, while a test that fails, through its cycle watchdog
included, does.

.. list-table::
   :header-rows: 1

   * - ID
     - Unit
     - File
     - Line
     - Original
     - Mutant
     - Test
     - Result
