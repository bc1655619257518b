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

The design, as specified in `doc/`:

- One AXI4 slave port, 512-bit data, 10-bit IDs, 256 reads and 128 writes outstanding, per-ID response order and same-page ordering through one hazard table.
- Adaptive 1 KiB or 4 KiB granularity per page against the threshold mu_blk, and Deflate kept only when its gain outweighs its slower decode (mu_huff, phi).
- A fused dual-stream compressor at 8 bytes per cycle that emits the 4 KiB and the 1 KiB-bounded token streams from one search window, with LZ4 streams shaped to the decoder's cycle model.
- Pooled LZ4 decoders at 32 bytes per cycle and Deflate decoders at two symbols per cycle, assigned oldest deadline first, returning the requested line in the cycle it completes.
- Data-ECC disaggregation, with CRC-32C segments in the data and RS(80,64) check bytes in a separate region. A failed x4 device is corrected by blind and erasure decoding, with one retry before a line is poisoned.
- Slab allocator with classes of 1 to 65 stripes, DRAM free lists and deferred free.
- Two shipped builds from one parameter package: Large (8 subchannels, 1 TiB, 256 frames, 4 compressors, 8 LZ4 and 4 Deflate decoders) and Small (4 subchannels, 256 GiB, 64 frames, 2 compressors, 4 LZ4 and 2 Deflate decoders).

## Status

The block does not yet run end to end: `rga_top` is not built, the ports of the hazard table, page buffer and map still have to be reconciled, and the Deflate decoder and encoder and the fault-recovery path are not built. These units are built and pass their own tests under `make test`, which lint and elaborate cleanly for both builds:

| Unit | What is built |
|---|---|
| `rga_lzc` | Fused dual-stream compressor, shaping, Deflate histograms |
| `rga_enc` | Token buffers, LZ4 serializer, mode selection |
| `rga_integ` | CRC-32C, RS(80,64) encoder and errors-and-erasures decoder, write side, read side |
| `rga_lzd` | LZ4 decoder |
| `rga_chan`, `rga_chan_dispatch` | Subchannel scheduler and decoder dispatcher |
| `rga_alloc` | Slab allocator with deferred free |
| `rga_map` | Map cache, write-back buffer, walker |
| `rga_pbuf` | Page buffer: frames, merges, fills, victims, eviction streams |
| `rga_host_hazard` | Hazard table of `rga_host`: per-page order, waits, reader epochs |
| `rga_csr` | APB4 registers |
| `rga_host_axi` | AXI4 front end of `rga_host` |

The known-issues list, [doc/known_issues.rst](doc/known_issues.rst), names every missing part, failing test and missed target.

## Documents

The specification is in `doc/`, starting at `doc/index.rst`. Ports, registers and every host-visible ordering rule are in `doc/interface.rst`, and software uses `sw/rga_regs.h`.

## Build and test

| Command | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on each lint top for the Large and Small builds, and the Verible format check |
| `make elab` | Yosys elaboration of each top, failing on latches, loops, undriven or multiply driven nets |
| `make test` | Every registered unit test, self-checking, from random initial state with assertions on |
| `make model` | The page-lifecycle models in rumur (outside CI) |
| `make formal` | Bounded SymbiYosys proofs on the landed units and the same properties in Verilator (outside CI) |
| `make mutants` | The planted one-line faults of `dv/mutants/mutants.tsv`, each run against its test |
| `make synth-units` | Unit synthesis on ASAP7 and slow-corner timing (outside CI) |
| `.ci/run` | The CI entry, which installs what it needs and then runs `make lint`, `make elab`, `make test` and `make mutants` |

The Python checks use lz4, reedsolo and crc32c, which `.ci/run` installs with pip, and zlib from the standard library.

## Measured results

No figure has been measured at the top level yet. These come from the unit tests, each named by the make target that printed it.

| Figure | Measured | Target | Target of |
|---|---|---|---|
| Compressor throughput, back to back | 511.9 cycles per page | 512 | `make test-lzc` |
| 4 KB LZ4 output over the corpus | 1.388 times lz4's default | at most 1.15 (missed) | `make test-lzc` |
| Encoder throughput in every built mode | 512 cycles per page | 512 | `make test-enc` |
| LZ4 decoder on shaped streams, worst line | 1 cycle inside C(p) + 10 | within C(p) + 10 | `make test-lzd` |
| Write-side integrity, worst page (raw) | one page every 326 cycles | 512 | `make test-integ` |
| RS decoder latency | 12 cycles, one codeword per cycle | 12 | `make test-integ` |
| Subchannel read rate at the port | 0.875 stripes per cycle | 0.889 | `make test-chan` |
| Write wait under saturated reads | 259 cycles | 296 (design bound) | `make test-chan` |
| Map-cache hit result | 3 cycles | 3 | `make test-map` |

Unit synthesis at the slow corner is reported by `make synth-units` in the Synthesis chapter.
