Known issues
============

Each entry is one missing feature, failing test or missed target, with
the reason. An entry leaves the list only when the work has landed and
its tests pass.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Issue
     - Reason
   * - ``rga_top`` does not exist.
     - The units are built and tested one by one before they are
       connected.
   * - ``rga_host`` (AXI4 slave and hazard table) is not built.
     - The hazard table waits for the page-lifecycle models to settle the
       ordering rules.
   * - ``rga_pbuf`` and ``rga_map`` are not built.
     - They follow the hazard table.
   * - ``rga_csr`` is not built, so the register map exists only in this
       specification and ``sw/rga_regs.h``.
     - It needs the units whose settings and counters it carries.
   * - ``rga_infl`` and the Deflate encoder in ``rga_enc`` are not built.
     - Deflate belongs to the second release. ``DEFLATE_ENABLE`` stays 0
       until then.
   * - Fault recovery (RS decoder, ECC fetch, retry, poison requests,
       line-poison masks) and patrol scrub are not built.
     - They belong to the third release. Until then a CRC failure ends the
       job in error.
   * - ``rga_lzc``, ``rga_enc``, ``rga_lzd``, ``rga_integ``, ``rga_chan``
       and ``rga_alloc`` are not at the top level.
     - They are still being built and tested as units.
   * - The top-level test suite of the Test plan chapter does not run.
     - It needs ``rga_top``. No figure has been measured at the top level.
   * - ``make formal``, ``make coverage``, ``make mutants``, ``make pnr``
       and ``make synth`` are not in place.
     - They join once every unit runs at the top level (``make mutants``
       as each unit's tests first pass).
   * - The Small build's loaded Deflate-1K bound is not measured.
     - Without two lanes per decoder the estimate was about L + 4300
       against 4L + 2880. It needs ``rga_infl`` and the top-level suite.
