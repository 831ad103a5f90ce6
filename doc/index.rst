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
   * - `Bolster-LLC Slice Interface Specification <interface.rst>`_
     - Ports, flits, flows, registers, power, errors, reset and collisions
   * - `Bolster-LLC Slice Microarchitecture <architecture.rst>`_
     - Units, tag pipeline, storage, ordering rules, budgets and changes
   * - `Bolster-LLC Slice Unit Interfaces <unit_interfaces.rst>`_
     - Signal-level contract between the units
   * - `Bolster-LLC Common Block Library <common.rst>`_
     - RAM wrappers, clock gate, reset synchronizer, FIFOs, arbiters, SECDED
   * - `Bolster-LLC Ingress, Egress and Registers <front_end.rst>`_
     - Ingress, egress and registers
   * - `Bolster-LLC Tracker Table <tracker.rst>`_
     - Trackers, BI table, hazard CAM and chains
   * - `Bolster-LLC Tag Pipeline and Partitions <tagpipe.rst>`_
     - Pipeline stages, lookup, replacement and reservation
   * - `Bolster-LLC Snoop Engine, Data Array and Data Buffer <datapath.rst>`_
     - Snoop engine, data array and data buffer
   * - `Bolster-LLC Memory Port and Maintenance Engine <memport.rst>`_
     - AXI4 manager, write-back buffer and maintenance engine
   * - `Bolster-LLC Power Controller and Array Sleep <power.rst>`_
     - Power controller, clock domains, way gating and array sleep
   * - `Bolster-LLC Protocol Models <models.rst>`_
     - Murphi models of the protocol and of the tag pipeline
   * - `Bolster-LLC Synthesis and Timing <synthesis.rst>`_
     - ASAP7 synthesis flow, constraints, reports and results
   * - `Bolster-LLC Slice Verification <verification.rst>`_
     - Top-level testbench, reference model, scoreboard and test plan
   * - `Bolster-LLC Design Review <design_review.rst>`_
     - Review findings, fixes and covering tests
   * - `Bolster-LLC Known Issues <known_issues.rst>`_
     - Failing tests, open targets, features not built and weaknesses
