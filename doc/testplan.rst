Test plan
=========

The block is verified at the top level by the C++ Verilator harness in ``dv/tb``,
which runs the tests of ``dv/tests/cases/ci.list`` against the transaction-level
model, and by the unit testbenches in ``dv/unit``. Coverage of those runs is
measured by ``make coverage``, and the functional cover points below must each be
reached.

Coverage
--------

``make coverage`` builds the harness at ROWS=8 and at ROWS=32 and every unit
testbench with Verilator line and branch coverage (``--coverage-line``) and with the
cover points (``--coverage-user``). It runs every test of the CI list once, on the
ROWS=8 harness when the test fits that build and on the ROWS=32 harness otherwise,
and every unit testbench with seed 1. The harness itself reports the smallest build
of each test (``+tests``), so the split needs no list of its own. The data of the
runs that passed is merged with ``verilator_coverage``. Tests that fail as known
issues still run, but their data is left out.

A line or branch point is counted once per module and source position, so it is
covered when any instance of its module reaches it in any test or testbench, in
either build. Only files under ``rtl/`` are counted, and the bound checkers are
excluded. Every exclusion is made in ``dv/coverage/waivers.vlt`` with its reason.
The target fails when the total line or branch coverage is below 90%, when a cover
point of the table below is not hit, or when a test or testbench fails other than
as a known issue.

The figures below were measured by ``make coverage COV_PARALLEL=2 COV_JOBS=1
COV_BUILD_JOBS=1``, which runs at most two processes at a time, on the design with
the append path and the write tracker. Line points are Verilator's statement
blocks, and branch points are the arms of every ``if`` and ``case``. The run passed,
with all 34 cover points hit, in 25 minutes on the shared 8-core machine. It ran 71
top-level tests on the ROWS=8 harness and 13 on the ROWS=32 harness, all passing.

.. list-table:: Coverage of ``rtl/``, measured by ``make coverage``
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - append
     - 165 of 167 (98.8%)
     - 271 of 276 (98.2%)
   * - common
     - 2 of 2 (100%)
     - 4 of 4 (100%)
   * - compute
     - 214 of 214 (100%)
     - 79 of 82 (96.3%)
   * - fetch
     - 89 of 90 (98.9%)
     - 198 of 198 (100%)
   * - front
     - 161 of 161 (100%)
     - 200 of 200 (100%)
   * - qload
     - 31 of 31 (100%)
     - 80 of 80 (100%)
   * - sched
     - 53 of 53 (100%)
     - 60 of 60 (100%)
   * - walk
     - 64 of 64 (100%)
     - 166 of 166 (100%)
   * - wb
     - 474 of 474 (100%)
     - 386 of 386 (100%)
   * - total
     - 1253 of 1256 (99.8%)
     - 1444 of 1452 (99.4%)

Cover points
------------

The cover points are the ``cover property`` statements of ``dv/sva/bza_cover.sv``,
bound to ``bza_top`` by ``dv/sva/bza_cover_bind.sv``. Each row names one test that
reaches the point in ``make coverage``. Other tests may reach it as well.

.. csv-table::
   :file: ../dv/coverage/cover_points.csv
   :header-rows: 1
   :widths: 25 50 25

``abort_commit_race`` first sweeps the abort one cycle at a time across the record
commit and then repeats the three delays around every point where the outcome
turns from ABORTED to OK, because the schedule of one job can differ from the next
by a cycle. ``cp_page_straddle`` needs two or more query tokens and so is reached
only on the ROWS=32 harness. ``cp_write_held`` is also reached on the ROWS=8 harness
by ``append_rewrite_one_token`` and ``append_rewrite_opened_page``, in which a
one-token append rewrites the position of an older append whose writes are answered
late. The uncovered lines and branches of the append unit and the fetch path have
not been examined yet.

Not covered
-----------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Point
     - Reason
   * - ``bza_acc_lane.sv``, both clamps of ``clamp_diff``
     - Neither arm is counted in any run. Both end in ``return``, which Verilator
       5.052 does not count in the functions of ``bza_wb_div_lane.sv`` either, so
       whether a test reaches them is not known.
   * - ``bza_score.sv``, the page factor rounding up to 2^32
     - No test has a K scale whose significand makes ``RNE_32(sig_q * m_K)`` carry
       out. The case needs a scale chosen for the softmax scale in use.
