.. =============================================================================
   index.rst : table of contents of the slice documents
   =============================================================================

=============================
Bolster-LLC Slice Documents
=============================

1 Contents
==========

The slice is documented in the files below, listed from the ports inwards.

.. list-table:: Documents
   :header-rows: 1
   :widths: 30 70

   * - Document
     - Contents
   * - `Interface specification <interface.rst>`_
     - Ports, flits, flows, registers, power, errors, reset and collisions
   * - `Microarchitecture <architecture.rst>`_
     - Units, tag pipeline, storage, ordering rules, budgets and changes
   * - `Unit interfaces <unit_interfaces.rst>`_
     - Signal-level contract between the units
   * - `Common blocks <common.rst>`_
     - RAM wrappers, clock gate, reset synchronizer, FIFOs, arbiters, SECDED
   * - `Front end <front_end.rst>`_
     - Ingress, egress and registers
   * - `Tracker table <tracker.rst>`_
     - Trackers, BI table, hazard CAM and chains
   * - `Tag pipeline <tagpipe.rst>`_
     - Pipeline stages, lookup, replacement and reservation
   * - `Datapath <datapath.rst>`_
     - Snoop engine, data array and data buffer
   * - `Memory port <memport.rst>`_
     - AXI4 manager and write-back buffer
   * - `Power <power.rst>`_
     - Power controller, clock domains, way gating and array sleep
   * - `Models <models.rst>`_
     - Murphi models of the protocol and of the tag pipeline
   * - `Synthesis and timing <synthesis.rst>`_
     - ASAP7 synthesis flow, constraints, reports and results
   * - `Verification <verification.rst>`_
     - Top-level testbench, reference model, scoreboard and test plan
   * - `Design review <design_review.rst>`_
     - Review findings, fixes and covering tests
   * - `Known issues <known_issues.rst>`_
     - Failing tests, open targets, features not built and weaknesses
