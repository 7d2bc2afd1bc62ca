=========================
Dulnain-RNIC Known Issues
=========================

1. Failing tests
================

Every test that fails is listed in the following table with its reason. A test
named in the Test column is expected to fail, and ``make test`` reports it as
XFAIL without failing. The list is kept true: a listed test that passes fails
``make test``.

.. list-table::
   :header-rows: 1
   :widths: 30 25 45

   * - Item
     - Test
     - Reason
   * - The integrated engine does not yet run end to end
     - ``top_smoke``, ``top_send_write_read``, ``top_write_then_read``,
       ``top_read_depth``, ``top_modify_active``, ``top_set_collide``,
       ``top_ctx_thrash``, ``top_fence_read``, ``top_budget_wakeup``,
       ``top_late_ack``, ``top_read_loss``, ``top_rnr_retry``,
       ``top_error_flush``, ``top_atomic_same_addr``, ``top_atomic_dup``,
       ``top_srq_order``, ``top_rx_cold_qp``, ``top_dead_peer``,
       ``top_rate_wake``, ``top_ctx_evict_staged``
     - Every unit passes its own test, but the two-engine tests stop on
       assertion failures or the cycle watchdog before their traffic
       completes. The integration cases are being worked through unit by unit.
   * - Performance targets not measured
     - ``top_line_rate``, ``top_shares``, ``top_isolation_across``,
       ``top_isolation_within``
     - The targets of the requirements (line rate, the two isolation targets
       and the weighted shares) are measured by these tests, which cannot run
       until the engine works end to end.
