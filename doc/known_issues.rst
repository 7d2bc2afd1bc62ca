=========================
Dulnain-RNIC Known Issues
=========================

1. Open items
=============

Every failing test, missed target and feature not yet built is listed in the
following table. A test named in the Test column is expected to fail, and
``make test`` reports it as XFAIL without failing. The list is kept true: a
listed test that passes fails ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Item
     - Test
     - Reason
   * - Responder parks committed packets in one queue, not per QP
     - ``resp_park``
     - A slow key or receive WQE fetch of one QP stalls placement for every QP,
       which breaks the rule that the receive path never waits on one QP's
       condition (architecture, section 9).
