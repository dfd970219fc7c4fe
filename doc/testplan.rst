Test plan
=========

Dunite-MMSE is verified by unit benches under ``dv/unit`` and by the top-level
testbench ``dv/tb/tb_top.sv``, which drives the block through its ports and
checks every output RE, register and counter against the C model. The tests
run at fixed seeds under Verilator. This chapter describes how you measure
coverage of that suite and lists the cover points that the suite must hit.

Running coverage
----------------

``make coverage`` builds every unit bench and the top-level testbench at every
build size once, with line, branch and covergroup coverage, runs every test of
``make test`` on those builds, and merges the data file of each test with
``verilator_coverage``. ``make ci`` runs it in place of ``make test``, so the
test results and the coverage figures come from the same run. ``ONLY=`` limits
the run as for the other test targets, and you pass your own ``BUILD_DIR`` to
keep the results apart. The merged data is written to
``BUILD_DIR/coverage/merged.dat``, and the points of ``rtl/`` that no test hit
are listed beside it in ``merged.unhit``.

A test that stops at a failed check still writes its data file, because the
top-level testbench writes the coverage data from an exit callback when
``$fatal`` ends the simulation. The test still fails, and a test named in
``dv/known_issues.txt`` adds the coverage it reached before its failure.

The report gives line and branch coverage of ``rtl/`` in total and for each
unit, where a unit is the group of files ``rtl/dn_<unit>*.sv``. Files that
match no unit (the shared RAM, skid and arithmetic blocks) are reported as
``shared``. A branch is a decision arm: each arm of an ``if``, ``else``,
``case`` item or conditional operator. A line is a straight block of
statements. A point counts once, whichever build or instance hit it.

The target fails when any of these holds:

* a test's data file is missing or empty, or a line of the merged file cannot be parsed
* line or branch coverage of ``rtl/`` in total, or of any unit, is below 90 percent
* a unit has no point in the data
* a covergroup of the table below has no data, a bin of it has no hit, or the
  run holds no cover point data at all
* a line of ``dv/coverage_exclusions.txt`` cannot be parsed, matches no point
  or matches a point with hits

A failing test that is not a known issue also fails the target, after the
report is printed. A run limited with ``ONLY=`` prints its figures but fails on
the units, cover bins and exclusions that its tests do not reach.

Exclusions
----------

``dv/coverage_exclusions.txt`` holds one exclusion a line, written as
``rtl/FILE.sv:LINE`` or ``rtl/FILE.sv:FIRST-LAST`` and followed by the reason.
A list of arms after a further colon (``rtl/dn_cfg.sv:70-80:case``) limits the
exclusion to those kinds of point, named as in the data file (``if``,
``else``, ``case``, ``cond_then``, ``cond_else`` and ``block``). Otherwise
every point on those lines is left out of both figures. Only points that no
test can hit are excluded, so an excluded point with hits fails the target.
The file holds two kinds of exclusion:

* functions that run only at elaboration, to build constants
* decision arms whose statement is a ``return``

Verilator 5.052 places the counter of a decision arm after the statements of
the arm. In an arm that ends with ``return`` the counter is never reached, so
the arm reads 0 hits however often it is taken. The ``else`` arm of such an
``if`` is counted, and its count falls short of the function's own count by
the number of times the ``return`` arm was taken. A function written with a
result variable and a single ``return`` at its end is counted in full.

Cover points
------------

The cover points are covergroups in ``dv/tb/tb_coverage.sv``. They sample
only the top-level ports and the register port transactions of the
testbench, so they do not depend on the RTL structure.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Covergroup
     - Sampled event
     - Bins
   * - ``cg_alloc``
     - Each enabled allocation of a table when ``active_epoch`` changes, taken
       from the ``SH_DESC`` writes that got ``OKAY`` before the commit write
     - ``LAYERS`` 1 to 8 crossed with ``GRAN`` 1, 2 and 4 PRBs
   * - ``cg_program``
     - The first beat of each estimate granule, with the layer count of its
       allocation in the table of the granule's source epoch
     - Program size P (2 for 1 and 2 layers, 4 for 3 and 4, 8 above) of the
       granule crossed with that of the granule before
   * - ``cg_commit``
     - A commit write that got ``OKAY``
     - Accepted in the cycle before a boundary strobe, in the boundary cycle
       and in the cycle after
   * - ``cg_reject``
     - A read of ``COMMIT_STATUS`` that shows a result in state 0
     - Result codes 1 to 5
   * - ``cg_flags``
     - Each output RE accepted at ``m_axis_eq``
     - Each of the seven flags set
   * - ``cg_late``
     - Each cycle with ``m_axis_eq_tvalid`` high
     - An RE flagged ``LATE`` held with ``m_axis_eq_tready`` low
   * - ``cg_abort``
     - An ``ABORT`` write that got ``OKAY``, classified in its accept cycle
     - Quiet (output idle, no sample beat in the last 64 cycles), filling
       (output idle, recent sample beats), draining (output valid and ready)
       and stalled (output valid, not ready)
   * - ``cg_mask``
     - Each table change of ``active_epoch``
     - An enabled allocation whose ``ANT_MASK`` differs from the table before

Note that the covergroup figures that the simulator reports through
``get_coverage()`` are not used, because they read 0 in the Verilator release
of the build. The report reads the hit count of every bin from the merged data
file instead.

The cover points follow the ports, so they are approximations in two places.
The layer count of a granule in ``cg_program`` is taken from the table of the
epoch in its ``tuser``, which is the table that the block uses only when the
source epoch is right. The abort classes of ``cg_abort`` describe the ports in
the accept cycle and do not show which REs are still inside the block.
