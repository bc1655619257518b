Riga-IMC
========

Riga-IMC is an inline memory compression block for a CXL Type 3 memory
expander. It serves 64-byte host reads and writes on a 512-bit AXI4 port
and stores every 4 KiB page in DDR5 as LZ4 or Deflate, at 1 KiB or 4 KiB
granularity, with per-segment CRC-32C on the read path and Reed-Solomon
check bytes kept apart and fetched only when a CRC fails. It runs at
450 MHz on ASAP7 and ships in a Large build (eight subchannels, 1 TiB) and
a Small build (four subchannels, 256 GiB).

The Interface chapter specifies everything seen at the ports and
registers. The chapters after it describe the design behind them, and the
unit chapters describe each unit's own implementation.

.. toctree::
   :maxdepth: 2

   interface
   architecture
   storage_format
   flows
   ordering
   budgets
   lz4_cycle_model
   mode_selection
   error_path
   design_review
   test_plan
   known_issues
   page_lifecycle_model

.. toctree::
   :maxdepth: 1
   :glob:

   units/*
