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
   * - Units not yet built
     -
     - The register file, doorbell manager, context cache, WQE prefetcher, key
       cache, scheduler, payload buffer, DMA engine, builder, receive parser,
       responder, requester reliability and completion engine are being built
       against the fixed interfaces of the microarchitecture document.
