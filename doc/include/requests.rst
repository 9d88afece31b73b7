..
   =============================================================================
   requests.rst : outcomes where requests meet on one resource
   =============================================================================

Requests That Meet
------------------

The outcome wherever two requests meet on one register or resource is given
in the following table.

.. list-table:: Outcomes of meeting requests
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Outcome
   * - COMMIT while a commit is pending or waiting, DP_RESET 0
     - PSLVERR, the write has no effect, the pending commit goes on
   * - COMMIT with DP_RESET, in one write or while DP_RESET is 1
     - No error, the shadow set is applied by the reset, no target
   * - DP_RESET set while a commit is pending
     - The pending commit is applied in full at once, the pend flags clear
   * - DP_RESET set while a snapshot or load is pending
     - Request cancelled, SNAP_CANCEL or LOAD_CANCEL set. A ``snap_done`` or
       ``load_done`` in the same cycle as the cancel is ignored
   * - SNAP_REQ or LOAD_REQ while DP_RESET is 1
     - Accepted, then cancelled in the next cycle and flagged
   * - Snapshot and load at the same target
     - Refused with PSLVERR at the second request
   * - ``snap_done`` while software reads SNAP_TAP
     - Each word read is whole, old or new
   * - Write to a pilot bank that is active or released and not yet free
     - PSLVERR, no change
   * - Write of 1 to an ERR_STATUS bit in the cycle its event sets it
     - The set wins, the bit stays 1
   * - CNT_CLEAR in the cycle a counter counts
     - The clear wins, the counter reads 0
   * - Shadow write while a commit is pending
     - Allowed. The shadow changes, the pending commit keeps the set it took
   * - Shadow write while a commit waits for its search
     - PSLVERR, no change
   * - Access in the first cycle after ``rst_n`` rises
     - One wait state, then completes normally
