# Riga-IMC

Riga-IMC is an inline memory compression block for a CXL Type 3 warm-memory expander, written in SystemVerilog. It takes 64-byte host reads and writes on a 512-bit AXI4 port, keeps recently written pages in an on-chip page buffer, and stores every 4 KiB page in DRAM as LZ4 or Deflate at 1 KiB or 4 KiB granularity. Below it sit up to eight DDR5 8+2 x4 subchannels, each on its own 640-bit stripe port. Reads check a CRC-32C per segment, and Reed-Solomon check bytes are stored apart from the data and fetched only when a CRC fails. The target is one 450 MHz clock on ASAP7.

```
 AXI4 --> host --(ordered page ops)--> pbuf --hit--> host
           |                            | miss / fill / evict
           |                            v
           |                           map --job--> dispatch --> chan[s] --stripe port--> DDR5
           |                                                        |
           |      lzd pool / infl pool <==crossbar== integ rd[s] <--+
           |<--line--+           +--fill--> pbuf
 pbuf --frame--> lzc --tokens--> enc --stream--> integ wr --stripes--> chan[slab's s]
 APB4 --> csr (thresholds, statistics, commands, interrupt)
```

## Features

- One AXI4 slave port, 512-bit data, 10-bit IDs, 256 reads and 128 writes outstanding, per-ID response order and same-page ordering through one hazard table.
- Adaptive 1 KiB or 4 KiB granularity per page against the threshold mu_blk, and Deflate kept only when its gain outweighs its slower decode (mu_huff, phi).
- A fused dual-stream compressor at 8 bytes per cycle that emits the 4 KiB and the 1 KiB-bounded token streams from one search window, with LZ4 streams shaped to the decoder's cycle model.
- Pooled LZ4 decoders at 32 bytes per cycle and Deflate decoders at two symbols per cycle, assigned oldest deadline first, returning the requested line in the cycle it completes.
- Data-ECC disaggregation, with CRC-32C segments in the data and RS(80,64) check bytes in a separate region. A failed x4 device is corrected by blind and erasure decoding, with one retry before a line is poisoned.
- Slab allocator with classes of 1 to 65 stripes, DRAM free lists and deferred free.
- Two shipped builds from one parameter package: Large (8 subchannels, 1 TiB, 256 frames, 4 compressors, 8 LZ4 and 4 Deflate decoders) and Small (4 subchannels, 256 GiB, 64 frames, 2 compressors, 4 LZ4 and 2 Deflate decoders).

The parts not yet implemented or not yet at the top level are listed in [doc/known_issues.rst](doc/known_issues.rst). The block does not yet run end to end.

## Documents

The specification is in `doc/`, starting at `doc/index.rst`. Ports, registers and every host-visible ordering rule are in `doc/interface.rst`, and software uses `sw/rga_regs.h`.

## Build and test

| Command | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on each lint top for the Large and Small builds, and the Verible format check |
| `make elab` | Yosys elaboration of each top, failing on latches, loops, undriven or multiply driven nets |
| `make test` | Every registered unit test, self-checking, from random initial state with assertions on |
| `make model` | The page-lifecycle models in rumur (outside CI) |
| `.ci/run` | The CI entry, which installs what it needs and then runs `make lint`, `make elab` and `make test` |

The Python checks use lz4, reedsolo and crc32c, which `.ci/run` installs with pip, and zlib from the standard library.

## Measured results

No figures have been measured at the top level yet. Unit tests print their own figures beside their targets. The targets themselves are in `doc/budgets.rst`.
