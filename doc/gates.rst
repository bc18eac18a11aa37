Gate-level test
###############

The synthesized netlist of the full build runs a top-level test in the simulator, with every
register and RAM starting from X. The run shows that the netlist leaves reset with every control
output known and that it behaves as the RTL does at its ports. You start it with ``make gates``.
A routed unit runs its own unit tests in the same way with ``make gates-routed`` (see Routed units).

Running the test
================

``make gates`` synthesizes the full build into ``build/gates/`` with the same script and
constraints as ``make synth``, then runs one top-level test on the netlist through
``dv/run_tests.py``. The netlist is synthesized again only when the RTL, the constraints or the
synthesis script have changed. The run passes only if the test passes and no check fires.

By default the test is ``RegisterResetAndAccess`` of ``test_top_host``. It reads the reset value of
every register, then writes and reads back the read-write fields, partial strobes, read-only and
unlisted addresses, and a write and read in the same cycle. You choose another test with
``GATES_TEST`` (the module) and ``GATES_FILTER`` (the test name). A run stops after
``GATES_TIMEOUT`` seconds (4 hours by default), which is too short for the smoke test::

    make gates GATES_TEST=test_top_smoke GATES_FILTER=Smoke GATES_TIMEOUT=172800

The simulation uses these parts:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Part
     - Source
   * - Netlist
     - ``build/gates/az_top.v``, renamed to ``az_top_netlist`` in ``build/gates/az_top_netlist.v``
   * - Cell models
     - the ASAP7 RVT behavioral models of the flow's platform, with timing checks and path delays off
   * - RAM models
     - ``rtl/az_macros_sim.f``, the same models as in the RTL tests
   * - Top-level wrapper
     - ``dv/gates/az_top.sv``, a module ``az_top`` with the RTL's ports and parameters that holds the
       netlist and the known-value checker
   * - Testbench
     - ``dv/tb/az_tb.sv`` and the cocotb environment, unchanged

The wrapper stops the run if the testbench asks for a build other than the full one (three bands,
``az_weil`` and ``az_loop``), because the netlist has no parameters. The testbench reads only its
own ports and counters, and it reaches the block through the ports of ``az_top`` alone, so every
signal that the tests use exists at gate level. The concurrent assertions inside the RTL units are
not part of the netlist and do not run.

Known-value check
=================

``dv/gates/az_known_check.sv`` checks on every core-clock edge, from the first edge after the core
reset is released to the end of the run, that the outputs below are neither X nor Z. At the end it
prints the number of cycles checked, and it fails the run if that is below 300.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - When
     - Outputs
   * - Every cycle
     - ``s_axil_awready_o``, ``s_axil_wready_o``, ``s_axil_bvalid_o``, ``s_axil_bresp_o``,
       ``s_axil_arready_o``, ``s_axil_rvalid_o``, ``s_axil_rresp_o``, ``m_axi_awvalid_o``,
       ``m_axi_wvalid_o``, ``m_axi_wlast_o``, ``m_axi_bready_o``, ``m_axi_arvalid_o``,
       ``m_axi_rready_o``, ``irq_o``, ``pps_o``
   * - While ``m_axi_awvalid_o`` is asserted
     - every ``m_axi_aw*`` field
   * - While ``m_axi_wvalid_o`` is asserted
     - ``m_axi_wdata_o``, ``m_axi_wstrb_o``
   * - While ``m_axi_arvalid_o`` is asserted
     - every ``m_axi_ar*`` field

The testbench itself checks that ``s_axil_rdata_o`` is known whenever ``s_axil_rvalid_o`` is
asserted. The write path gates ``m_axi_wlast_o`` with
``m_axi_wvalid_o``, because its beat register has no reset.

The checker was shown to fail on the RTL with an X planted on ``irq_o``, which fired from the first
cycle after reset, and with an X planted on ``m_axi_awqos_o`` while ``m_axi_awvalid_o`` was
asserted, which fired on every one of the 90 address transfers of the smoke test.

Results
=======

The figures come from one run of ``make gates`` on the current RTL, the three-band full build, on
an 8-core machine shared with other jobs. The synthesis used two threads and the simulation one.
The netlist is synthesized as ``make synth`` does, with the period aimed at the core clock
(``doc/timing.rst``), and both gave the same netlist of 953,607 cells.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Step
     - Result
     - Wall time
     - Peak memory
   * - Synthesis of the full build (``make gates``)
     - 953,607 cells, 283,317 registers, 459 processor-seconds
     - 5.0 minutes
     - 3.7 GB
   * - ``RegisterResetAndAccess`` on the netlist (``make gates``)
     - passed, 560 cycles checked, no unknown output, 571 processor-seconds
     - 6.7 minutes
     - 15.0 GB

The simulation's wall time covers the build of the netlist and the test. The test itself took 366
seconds for 1,075 ns of simulated time, about 572 core cycles. The two-band netlist of version 1.0
(969,367 cells, 282,837 registers) passed the same test with 500 cycles checked.

An earlier netlist of 1,133,626 cells, synthesized at the given clock before the write path gated
``m_axi_wlast_o``, also passed ``RegisterResetAndAccess`` (496 cycles checked, 13 minutes,
15.4 GB). On that netlist the simulator built the design in about 4 minutes with a peak of 15.4 GB
and then simulated in 8.7 GB at about 0.8 core cycles per second. ``Smoke`` of ``test_top_smoke``
(``make gates GATES_TEST=test_top_smoke GATES_FILTER=Smoke``) ran on it for 28 minutes in 15.7 GB
and was stopped at 1,029 ns with no check fired, after the front end had been reset and calibrated
and ``ID`` and ``CONFIG`` had read correctly. The smoke test needs about 25,000 core cycles, which
is about nine hours at that speed, so its tracking part has not run on a netlist.

Routed units
============

A unit's routed netlist runs the unit's own test rows of ``dv/tests.txt`` from X, with the ASAP7
RVT cell models and no timing. Only the unit is a netlist. Every other module of its testbench,
such as ``az_time`` beside the front end or ``az_regs`` beside the dispatcher, stays RTL. You lay
the unit out first and then start the run::

    make pnr UNIT=az_fe
    make gates-routed UNIT=az_fe

``make gates-routed`` takes ``6_final.v`` of the unit's layout (``doc/layout.rst``) and fails if
``rtl/`` differs from the copy that ``make pnr`` read. It renames the routed module to
``<unit>_netlist`` and writes a test table into ``build/gates_routed/<unit>/`` in which each
chosen row has the unit's RTL file replaced by the netlist and a wrapper, ``dv/gates/<unit>.sv``.
The wrapper is a module with the RTL's name, ports and parameters. It holds the netlist and checks
its outputs. Each row runs under its own name with ``routed_`` in front, so that
``dv/known_issues.txt`` can name a netlist failure alone. The target prints the rows that hold the
unit but are not run. It runs outside CI.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Variable
     - Meaning
   * - ``UNIT``
     - ``az_fe`` or ``az_dispatch``, the units that have a wrapper.
   * - ``ROUTED_ROWS``
     - Rows to run. The default is every front-end row that the simulator runs (``fe_phase0``,
       ``fe_phase_mid``, ``fe_phase_end``, ``fe_jitter``, ``fe_agc``, ``fe_capture``) or the
       dispatcher's ``host`` row.
   * - ``ROUTED_TESTS``
     - Test modules to run instead of whole rows, for example ``test_dispatch``.
   * - ``PNR_OUT``, ``ROUTED_OUT``
     - The layout to read (``build/pnr`` by default) and the results folder.
   * - ``ROUTED_TIMEOUT``
     - Seconds a test may take, 14,400 by default.
   * - ``JOBS``
     - Tests run at once, one simulator thread each.

``COCOTB_TEST_FILTER`` in the environment limits the cocotb tests as in ``make test``.

The wrapper stops the run when the testbench asks for parameters other than those of the layout,
which ``make pnr`` records from ``PARAMS``. ``make pnr UNIT=az_dispatch`` lays out the dispatcher
with its default parameters, without ``az_weil``, ``az_loop``, ``az_acq`` and ``az_bsync``, which
is the build of row ``host``. The dispatcher of the full build is laid out with
``PARAMS="HAS_WEIL=1 HAS_LOOP=1 HAS_ACQ=1 HAS_BSYNC=1"`` and runs row ``host_units``
(``ROUTED_ROWS=host_units``), of which only ``test_reserved_bits`` has been run.

The capture test reads the cause of a sample discontinuity from the front end's register
``discontinuity_cause_q``. The wrapper takes it from the three register cells of that name in the
netlist, inverted because the cells give their complement. If the layout renames those cells, the
build of ``fe_capture`` fails.

Known-value check
-----------------

Each wrapper checks on every core-clock edge, from the first edge after the first core reset, that
the outputs below are neither X nor Z. At the end it prints the number of cycles checked and fails
the test if that is below 10. The minimum is low because ``test_first_access_after_reset`` ends 18
cycles after its reset. The front end has no output in its front-end clock. The assertions inside
the unit's RTL are not part of the netlist and do not run.

.. list-table::
   :header-rows: 1
   :widths: 15 35 50

   * - Unit
     - Every cycle
     - While the strobe is asserted
   * - ``az_fe``
     - ``slot_start_o``, ``slot_phase_o``, ``running_o``, ``fe_in_reset_o``, ``gap_o``,
       ``discontinuity_o``, ``ev_valid_o``, ``capture_ready_o``, ``capture_abort_o``,
       ``capture_discontinuity_o``, ``snap_valid_o``, ``snap_first_o``, ``agc_mag_o``,
       ``agc_sat_o``, ``dc_o``, ``snap_invalid_o``
     - ``slot_o`` (``slot_start_o``), ``ev_o`` (``ev_valid_o``), ``snap_sample_o``
       (``snap_valid_o``), ``snap_count_o`` (``snap_first_o``)
   * - ``az_dispatch``
     - ``cmd_ready_o``, ``busy_o``, ``opcode_o``, ``reject_o``, and the valid of every request
       port (code engine, secondary write, channel, epoch, PPS, memory read, acquisition, Weil,
       code load, loop, bit sync, event), and ``rd_data_ready_o``
     - the fields of each request port, ``chan_cmd_number_o`` with the channel command, and
       ``load_last_o`` and ``load_error_o`` with the load data

Results of the routed units
---------------------------

The front end's figures come from runs on its current three-band layout (``make pnr UNIT=az_fe
PNR_CORES=2``, 6,985 cells). Each of its commands also set ``ROUTED_OUT`` to a folder of its own, so
that one run does not remove the results of another. The dispatcher's run is on a layout of its
reduced parameters and of the RTL before its last changes (``make pnr UNIT=az_dispatch
PNR_CORES=2``, 20,555 cells and 3 macros), so it does not stand for its current layout row in
``doc/layout.rst``, which is of the full build's parameters. That row's layout ran
``test_reserved_bits`` of row ``host_units``. Every command ran on an 8-core machine shared with
other jobs.

.. list-table::
   :header-rows: 1
   :widths: 34 36 30

   * - Command
     - Tests
     - Result
   * - ``make gates-routed UNIT=az_fe ROUTED_ROWS="fe_phase0 fe_phase_mid fe_phase_end
       fe_jitter" JOBS=1``
     - those rows whole
     - 4 passed, 0 failed in 7 s, 40,284 to 40,297 cycles checked a test
   * - ``make gates-routed UNIT=az_fe ROUTED_ROWS=fe_agc COCOTB_TEST_FILTER=test_agc_windows``
     - ``test_agc_windows`` of ``fe_agc``, three bands
     - passed in 80 s, 21,564 cycles checked
   * - ``make gates-routed UNIT=az_fe ROUTED_ROWS=fe_capture
       COCOTB_TEST_FILTER=test_discontinuity_fifo_full``
     - ``test_discontinuity_fifo_full`` of ``fe_capture``
     - passed in 145 s, 33,586 cycles checked
   * - ``make gates-routed UNIT=az_fe ROUTED_ROWS=fe_capture
       COCOTB_TEST_FILTER=test_request_in_last_reset_cycle``
     - ``test_request_in_last_reset_cycle`` of ``fe_capture``
     - passed in 6 s, 996 cycles checked
   * - ``make gates-routed UNIT=az_fe ROUTED_ROWS=fe_capture
       COCOTB_TEST_FILTER=test_front_end_reset_mid_capture``
     - ``test_front_end_reset_mid_capture`` of ``fe_capture``
     - passed in 2,286 s, 598,960 cycles checked
   * - ``make gates-routed UNIT=az_fe ROUTED_ROWS=fe_capture
       COCOTB_TEST_FILTER=test_capture_next_sample``
     - ``test_capture_next_sample`` of ``fe_capture``
     - passed in 1,656 s, 536,100 cycles checked
   * - ``make gates-routed UNIT=az_dispatch``
     - row ``host`` whole, 34 tests, ``JOBS=1``
     - 33 passed, 1 failed in 3,686 s, from 18 to 4,802 cycles checked a test. The failure was
       ``test_first_access_after_reset``, below the former minimum of 50 checked cycles. With the
       minimum at 10 it passed alone, with ``COCOTB_TEST_FILTER=test_first_access_after_reset``,
       ``ROUTED_TESTS=test_regs`` and ``ROUTED_OUT=build/gates_routed/az_dispatch_rerun``.
   * - ``make gates-routed UNIT=az_dispatch ROUTED_ROWS=host_units
       ROUTED_TESTS=test_reserved_bits JOBS=1`` on the current layout row
     - ``test_reserved_bits`` of row ``host_units``, 13 tests, three bands
     - 13 passed, 0 failed in 513 s (568 processor-seconds), from 764 to 4,432 cycles checked a
       test

Every passing test saw every checked output known. The capture tests read their causes through the
register cells, as they expect: ``100`` (a full sample FIFO) in ``test_discontinuity_fifo_full`` and
``001`` (a front-end reset) in ``test_front_end_reset_mid_capture`` and
``test_request_in_last_reset_cycle``. The check was shown to fail with an X planted on the netlist's
``running_o`` of the front end, which fired on each of the 40,297 cycles of ``fe_phase0``, and on
the dispatcher's ``cmd_ready_o``, which fired from the first cycle of ``test_fifo_fill``.

A routed front end runs its SystemVerilog testbench rows at about 20,000 core cycles per second
(40,297 cycles of ``fe_phase0`` in 2 s). Under cocotb the same netlist runs at about 230 to 330 core
cycles per second in the longer tests, so ``test_capture_next_sample`` (536,100 cycles) took 1,656 s
where the RTL takes about 18 s. By that ratio the seven tests of ``fe_capture`` that were not run
would take about 4 processor-hours. Row ``host`` took 2,455 processor-seconds with the routed
dispatcher, where the RTL row takes about 32, and ``test_counters_and_sticky_bits`` alone (65,541
cycles of a saturating counter) took 2,653 s.

What was not run
================

- The smoke test, and every other top-level test, to completion on the netlist.
- Any run with timing (SDF) annotation.
- On a routed netlist: seven of the eleven tests of ``fe_capture``, the dispatcher with the full
  build's parameters but for ``test_reserved_bits`` (row ``host_units``), the rows ``host_nb1`` and ``host_units_nb1``, and every
  unit other than the front end and the dispatcher. Rows ``fe_phase0_verilator`` and
  ``host_verilator`` run in Verilator, which has no X state.
- The reduced builds (``NUM_BANDS=1``, ``HAS_WEIL=0``, ``HAS_LOOP=0``), which are not synthesized by
  this target.
- A run with a second seed.
