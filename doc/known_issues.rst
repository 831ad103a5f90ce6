.. =============================================================================
   known_issues.rst : features not built, checks not run, weaknesses
   =============================================================================

========================
Bolster-LLC Known Issues
========================

1 Open items
============

The slice is released with the open items below. Each names what is missing or
weak and why.

.. list-table:: Known issues
   :header-rows: 1
   :widths: 40 60

   * - Item
     - Reason
   * - Power states WAYS_REDUCED, RETENTION and OFF, way gating and bank
       light sleep are not built.
     - The power controller beyond ON is not yet written.
   * - Maintenance operations other than the initialization sweep are not
       built.
     - Not yet written.
   * - Patrol scrub and scrub repair are not built.
     - Not yet written.
   * - Way drain is not built.
     - Not yet written. It depends on the power controller.
   * - Coverage, formal and mutant targets do not run.
     - The make targets for them are not yet written.
   * - ``make synth`` and ``make pnr`` have not been run.
     - The make targets and the layout configuration are not yet written.
   * - The hit, miss, energy and drain targets are not measured.
     - The throughput and energy tests are not yet written.
   * - The tests that cover DR-1 to DR-17 and SR-1 to SR-5 are not written.
     - Not yet written.
   * - An AXI write error loses the line's data.
     - The data has left the WBB when the error arrives. It is logged as fatal
       and raises the interrupt.
   * - A reset of the slice alone cannot be recovered from.
     - The SF and dirty lines are lost. The link partners and every requester
       must be reset with the slice.
   * - A tag double-bit error can lose a dirty line and leave ``PART_OCC``
       inexact.
     - The way is treated as invalid. The error is logged as fatal.
   * - The energy proxy counts one enable per logical data macro, which the
       RAM wrapper spreads over several physical macros.
     - A 576-bit row is wider than any ASAP7 fakeram macro.
   * - Clusters that send an Evict for every clean eviction cap hits near 0.5
       per cycle.
     - One REQ lane carries twice the flits per line. This variant is
       reported as a figure, not against the hit target.
   * - A resend without a PCrdGrant, a flit sent without a credit, and a
       ``NODE_MAP`` write under traffic are not detected.
     - These are requester or software rule violations, and their outcome is
       undefined.
