Gate-level test
###############

The synthesized netlist of the full build runs a top-level test in the simulator, with every
register and RAM starting from X. The run shows that the netlist leaves reset with every control
output known and that it behaves as the RTL does at its ports. You start it with ``make gates``.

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

The wrapper stops the run if the testbench asks for a build other than the full one (two bands,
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

The figures come from one run of each step on an 8-core machine shared with other jobs. The
synthesis used two threads and the simulation one.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Step
     - Result
     - Wall time
     - Peak memory
   * - Synthesis of the full build (``make gates``)
     - 1,133,626 cells, 281,418 registers
     - 9 minutes
     - 3.3 GB
   * - ``RegisterResetAndAccess`` on the netlist (``make gates``)
     - passed, 496 cycles checked, no unknown output
     - 13 minutes
     - 15.4 GB
   * - ``Smoke`` on the netlist (``make gates GATES_TEST=test_top_smoke GATES_FILTER=Smoke``)
     - stopped at 1,029 ns, no check fired
     - 28 minutes
     - 15.7 GB

These runs were made before the write path gated ``m_axi_wlast_o``, when the checker looked at
that output only with ``m_axi_wvalid_o``. The simulator builds the netlist in about 4 minutes with a peak of 15.4 GB, then simulates in
8.7 GB at about 0.8 core cycles per second. ``RegisterResetAndAccess`` takes 954 ns of simulated
time, 507 core cycles. The smoke test needs about 25,000 core cycles, which is about nine hours at
that speed. It was stopped after the front end had been reset and calibrated and ``ID`` and ``CONFIG``
had read correctly, so the tracking part of the smoke test has not run on the netlist.

What was not run
================

- The smoke test, and every other top-level test, to completion on the netlist.
- A netlist after place and route, and any run with timing (SDF) annotation.
- The reduced builds (``NUM_BANDS=1``, ``HAS_WEIL=0``, ``HAS_LOOP=0``), which are not synthesized by
  this target.
- A run with a second seed.
