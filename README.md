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

The LZ4 path runs end to end in `rga_top`: host writes merge into page-buffer frames, frames are compressed, stored with CRC segments and separate check bytes, and read back through the map cache, the subchannel schedulers and the pooled LZ4 decoders. Flush and invalidate act as the Interface chapter specifies. The top-level suite runs it against a page model and a Python decode of every stored page. CI runs its eleven-test CI set on the Small build at a small configured capacity (`make test-top-small`), where every test passes, and the reduced and Large builds run the same set outside CI, where every test passes too. The encoder writes Deflate pages (one dynamic block per chunk) when `DEFLATE_ENABLE` is set and the mode rule keeps them, and the Deflate decoder pool reads them back. On the Small build the top-level Deflate tests check every stored chunk with zlib, every eviction's mode against the mode rule, and idle reads of Deflate pages against their bounds, outside CI. A failing CRC segment of an LZ4, raw or Deflate chunk is corrected on the memory side: a run of neighbouring failing segments is fetched with its check bytes, decoded blind and with device erasures on the one shared RS decoder, read once more if that fails, and the chunk is resent to its LZ4 decoder, raw-line builder or Deflate lane, which restarts. When the retry of a host read's chunk still fails, the memory side raises one poison request for the job, and the front end takes it at once and applies it to the map entry through the hazard table only if the entry still names the failing slab, counting it in `ERR_POISONED`. On a raw page the applied request converts the page instead: a fill and an eviction through the hazard table store it raw with n = 1 and a line-poison mask of its failing lines. A fill's failing lines are poisoned in its frame and reach DRAM as the raw page's line-poison mask, and host reads and fills of such a page read the mask first, so only the lines it names answer SLVERR. Map-table stripes and free-list nodes are checked and corrected from their own check bytes. Patrol scrub is not built (known-issues list).

A read that the page buffer answers completes at the host only once the hazard table has its map resolution, so its read tag is never reused while the table still counts it. Reads held in the hazard table behind their own page's zero-range step or commit are parked, with room for every read tag, so reads of other pages pass them. The dispatcher's pools assign a read to a free decoder in every cycle, oldest deadline first, and a read queued behind a decoder's current LZ4 job waits in its subchannel's park buffer, not at the integrity input. Every decoder slot of the crossbar queues a whole chunk, so a job leaves read-side integrity at stripe rate, and a pool hands a decoder a job only while the job's subchannel has a short backlog of stripes still to come. A hung top-level run, or a single request starved while others complete, fails in cycles, on the host master's progress watchdog, on its per-request age limit or on the test's cycle budget (Verification environment chapter).

| Part | What is built |
|---|---|
| `rga_top` | Register block, front end, compression path and memory side |
| Front end | AXI4 front end and hazard table of `rga_host`, `rga_pbuf`, `rga_map`, read completion, read jobs, fills, commits, init, zero-range, flush and invalidate |
| Compression path | Per compressor `rga_lzc` (histograms in RAM), `rga_enc` (LZ4 and Deflate writers, mode selection) and write-side `rga_integ`, slab requests, commits held until their stripes are written |
| Memory side | `rga_alloc`, `rga_chan_dispatch`, `rga_chan` and read-side `rga_integ` per subchannel, the `rga_lzd` and `rga_infl` pools, park buffers for queued LZ4 reads, raw-line builders, an error path per subchannel that corrects, retries, resends and poisons LZ4, raw and Deflate chunks, and the Deflate lanes' next-job tables |
| `rga_integ` | CRC-32C, RS(80,64) encoder, the segment correction engine `rga_integ_fix` of each subchannel, and one errors-and-erasures decoder shared by every subchannel, the map-table check and the free-list node check |
| `rga_csr` | APB4 registers |

The known-issues list, [doc/known_issues.rst](doc/known_issues.rst), names every missing part, failing test and missed target.

## Documents

The specification is in `doc/`, starting at `doc/index.rst`. Ports, registers and every host-visible ordering rule are in `doc/interface.rst`, and software uses `sw/rga_regs.h`.

## Build and test

| Command | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on each lint top for the Large and Small builds, and the Verible format check |
| `make elab` | Yosys elaboration of `rga_top` (Small build, or the Large one with `ELAB_BUILD=LARGE`) and of the units it does not contain, failing on latches, loops, undriven or multiply driven nets; `make elab-units` elaborates every registered top |
| `make test` | Every registered unit and cluster test, and the top-level CI set on the Small build at 4096 pages (`make test-top-small`), self-checking, from random initial state with assertions on |
| `make test-top-large`, `make test-top` | The same CI set on the Large build and on the reduced build (outside CI) |
| `make test-top-all` | Every top-level test, including those that need parts not yet built (outside CI) |
| `make model` | The page-lifecycle models in rumur (outside CI) |
| `make formal` | Bounded SymbiYosys proofs on the landed units and the same properties in Verilator (outside CI) |
| `make mutants` | The planted one-line faults of `dv/mutants/mutants.tsv`, each run against its test |
| `make synth`, `make synth-units` | Synthesis of the whole Large build or of each unit on ASAP7, with slow-corner timing (outside CI) |
| `.ci/run` | The CI entry, which installs what it needs and then runs `make lint`, `make elab`, `make test` and `make mutants` |

The Python checks use lz4, reedsolo and crc32c, which `.ci/run` installs with pip, and zlib from the standard library.

A clean-checkout `.ci/run` of this revision's design and tests, pinned to two cores (`taskset -c 0,1`) while other builds ran on the machine's other cores, passed in 38 minutes (2,251 seconds) against a two-core target of 60 (Verification environment chapter, Continuous integration). The Large build's CI set is run outside CI before a landing, because its build would take a two-core run past 60 minutes.

## Measured results

Each figure names the make target that printed it. Top-level figures are from the reduced build unless the target names a shipped build.

| Figure | Measured | Target | Target of |
|---|---|---|---|
| Idle read, 1 KiB LZ4 page, map-cache hit, every line | L + 34 to L + 66 cycles (L = 40 and 120), measured before the decoder marker's table stage added one cycle | L + 72 | `make test-top` |
| Idle read, 4 KiB LZ4 page, map-cache hit, every line | L + 35 to L + 161 cycles (L = 40 and 120), measured before the decoder marker's table stage added one cycle | L + 168 | `make test-top` |
| Idle read, 1 KiB LZ4 page, Small build at 4096 pages, every line | at most L + 66 cycles (L = 40 and 120) | L + 72 | `make test-top-small` |
| Idle read, 4 KiB LZ4 page, Small build at 4096 pages, every line | at most L + 162 cycles (L = 40 and 120) | L + 168 | `make test-top-small` |
| ECC stripes read in the Small build's error-free CI set | 0 | 0 | `make test-top-small` |
| Idle read on the memory side, job accepted to line, worst line (L = 40) | 98 (LZ4-1K) and 195 (LZ4-4K) cycles | 100 and 196 | `make test-memory` |
| LZ4 and raw reads behind Deflate reads of their subchannel, memory side, accepted to line, worst (L = 40) | raw 70, LZ4-1K 192, LZ4-4K 284 cycles | 4 x idle less 12: 436, 436, 820 | `make test-memory` |
| 16 reads outstanding crowding one subchannel with LZ4-4K reads, memory side on two LZ4 decoders, accepted to line, worst (L = 40) | raw 174, LZ4-1K 380, LZ4-4K 814 cycles | 4 x idle less 12: 436, 436, 820 | `make test-memory-crowded` |
| ECC stripes read in error-free top-level tests | 0 | 0 | `make test-top` |
| Single-device fault, corrected LZ4-1K host read, accepted to line (memory side, L = 40) | 224 cycles (missed) | L + 72 - 12 + L + 48 = 188 | `make test-memory-fault-latency` |
| Single-device fault, corrected LZ4-4K host read, accepted to line (memory side, L = 40) | 318 cycles (missed) | L + 168 - 12 + L + 48 = 284 | `make test-memory-fault-latency` |
| Single-device fault, 44-stripe LZ4-4K chunk, line 63, cycles over the clean read (memory side, L = 40) | 120 (missed) | L + 48 = 88 | `make test-memory-fault-latency` |
| Single-device fault, corrected raw host read, accepted to line (memory side, L = 40) | 216 cycles (missed) | L + 72 - 12 + L + 48 = 188 | `make test-memory-fault-latency` |
| Single-device fault, corrected Deflate-1K host read, accepted to line (memory side, L = 40) | 840 cycles (missed) | L + 720 - 12 + L + 48 = 836 | `make test-memory-fault-latency` |
| Single-device fault, corrected Deflate-4K host read of line 35, cycles over the clean read (memory side, L = 40) | 111 (missed) | L + 48 = 88 | `make test-memory-fault-latency` |
| Segment correction, 17 or 18 codewords, one failed device, request to last beat | 73 cycles | | `make test-integ` |
| Shared RS decoder, Large build | 271,127 cells, worst slack +746 ps (replaces ten decoders, 2,125,153 cells fewer) | slack 150 ps | `make synth-unit-rga_integ_rsdec_share` |
| Segment correction engine, Large build | 43,518 cells, worst slack +1,277.9 ps | slack 0 | `make synth-unit-rga_integ_fix` |
| Shared RS decoder, longest wait for a grant | at most 16 cycles per other requester (160 Large, 96 Small); 31 measured against 48 with four requesters | bounded | `make test-integ` |
| Read after a partial write of the page, line 63 | L + 65 cycles | L + 72 | `make test-top` |
| 4 KB LZ4 output over the corpus | 1.115 times lz4's default | at most 1.15 | `make test-lzc-ratio` |
| Compressor throughput, back to back | 511.9 cycles per page | 512 | `make test-lzc` |
| Compression path, commits per compressor, steady state | 512 cycles per page | 512 | `make test-compress` |
| Encoder throughput in every mode, Deflate included | 512 cycles per page | 512 | `make test-enc` |
| Deflate chunks written by the encoder, inflated by zlib to their pages | 175 of 175 | all | `make test-enc` |
| Deflate chunks stored by the compression path, inflated by zlib | 45 of 45 | all | `make test-compress` |
| LZ4 decoder on shaped streams, four sequences per cycle, worst line | 1 cycle inside C(p) + 10 | within C(p) + 10 | `make test-lzd` |
| Write-side integrity, worst page (raw) | one page every 326 cycles | 512 | `make test-integ` |
| Read-side integrity intake over a run of jobs | 60.1 bytes per cycle (missed) | 80 | `make test-integ` |
| Deflate decoder, idle read of a 1 KiB chunk, worst line | 35 cycles inside L + 720 | L + 720 | `make test-infl` |
| Deflate decoder, idle read of a 4 KiB page, worst line | 32 cycles inside L + 2256 | L + 2256 | `make test-infl` |
| Deflate decoder, back-to-back reads of a 1 KiB chunk's last line on one lane | 488 cycles each alone, 410 with next jobs | | `make test-infl` |
| Deflate decoder, header and tables from the header's last bit | 37 cycles | 160 | `make test-infl` |
| Deflate decoder, one lane with next-job tables | 165,544 cells, worst slack -605 ps (missed) | 60,000 cells, slack 0 | `make synth-unit-rga_infl` |
| LZ4 decoder, after buffering | 463,787 cells, worst slack -518 ps (missed) | 200,000 cells, slack 0 | `make synth-unit-rga_lzd` |
| Encoder, Large build | worst slack +259.5 ps | 150 ps | `make synth-unit-rga_enc` |
| Idle read, 1 KiB Deflate page, Small build at 4096 pages, every line | at most L + 326 cycles (L = 40 and 120) | L + 720 | `make top-run-top_deflate_idle_latency TOP_BUILD=SMALL` |
| Idle read, 4 KiB Deflate page, Small build at 4096 pages, every line | at most L + 814 cycles (L = 40 and 120) | L + 2256 | `make top-run-top_deflate_idle_latency TOP_BUILD=SMALL` |
| Loaded Deflate read, 16 outstanding with writes offered at half the host bandwidth (0.25 writes a cycle accepted), Small build at 4096 pages, worst read | 1,616 cycles at L = 40, 2,009 at L = 120 | 4 x idle: 3,040 at L = 40, 3,360 at L = 120 | `make top-run-top_deflate_loaded TOP_BUILD=SMALL` |
| Deflate code construction, five sets of a page | 499 cycles | 512 | `make test-enc-code` |
| RS decoder latency | 12 cycles, one codeword per cycle | 12 | `make test-integ` |
| Subchannel read rate at the port, one job in ten a fill | 0.897 stripes per cycle at L = 40, 0.875 at L = 120 (0.889 with host reads alone) | 0.889 | `make test-chan` |
| Write wait under saturated reads | 259 cycles | 296 (design bound) | `make test-chan` |
| Map-cache hit result | 3 cycles | 3 | `make test-map` |
| Page buffer, Large build | 146,881 cells, worst slack +150.5 ps | 150,000 cells, slack 0 | `make synth-unit-rga_pbuf` |
| Hazard table, Large build | 74,066 cells, worst slack +269.9 ps | slack 0 | `make synth-unit-rga_host_hazard` |
| Dispatcher, Large build | 57,805 cells, worst slack +151.6 ps | slack 0 | `make synth-unit-rga_chan_dispatch` |
| Host port, Large build | 39,609 cells, worst slack +299 ps | 60,000 cells, slack 0 | `make synth-unit-rga_host_axi` |
| Whole design, Large build, before the RS decoder was shared | 12,490,244 cells, 1,688,062 µm² without RAMs, worst slack -628.5 ps, logic above the units -162.7 ps (missed) | slack 0 | `make synth` |
| Whole design, Small build, before the RS decoder was shared | 6,907,791 cells, 936,395 µm² without RAMs, worst slack -622.2 ps, logic above the units -145.2 ps (missed) | slack 0 | `make synth SYNTH_BUILD=SMALL` |
| Reads of free pages placed past parked reads, held-page phase | 3,975, longest wait at the port 9 cycles | | `make test-hazard` |
| Reads of other pages while eight reads of one page are held, reduced build, worst read | 180 cycles, none over its idle bound plus 32 | idle bound plus 32 | `make top-run-top_held_read_other_pages` |
| Idle read, Large build at 4096 pages, every line | at most L + 66 (LZ4-1K) and L + 162 (LZ4-4K) cycles (L = 40 and 120) | L + 72 and L + 168 | `make test-top-large` |
| Loaded read, 16 outstanding with writes at half the host bandwidth (0.500 and 0.494 writes a cycle accepted), Large build at 4096 pages, worst read | raw 115, LZ4-1K 232, LZ4-4K 310 cycles at L = 40; raw 184, LZ4-1K 308, LZ4-4K 359 at L = 120 | 4 x idle: 448, 448, 832 at L = 40; 768, 768, 1,152 at L = 120 | `make top-run-top_loaded_latency TOP_BUILD=LARGE TOP_BUILD_DIR=build/top_large TOP_ARGS=+PAGES=4096` |
| Loaded read, 16 outstanding with writes offered at half the host bandwidth (0.25 writes a cycle accepted), Small build at 4096 pages, worst read | raw 103, LZ4-1K 311, LZ4-4K 566 cycles at L = 40; raw 174, LZ4-1K 461, LZ4-4K 777 at L = 120 | 4 x idle: 448, 448, 832 at L = 40; 768, 768, 1,152 at L = 120 | `make top-run-top_loaded_latency TOP_BUILD=SMALL TOP_BUILD_DIR=build/top_small TOP_ARGS=+PAGES=4096` |
| Loaded read over pages of every mode together, 16 outstanding with writes at half the host bandwidth, half of them needing fills (0.503 and 0.499 writes a cycle accepted), Small build at 4096 pages, worst read | raw 190, LZ4-1K 282, LZ4-4K 463, Deflate-1K 1,208, Deflate-4K 5,273 cycles at L = 40; raw 189, LZ4-1K 331, LZ4-4K 582, Deflate-1K 1,250, Deflate-4K 5,127 at L = 120 | 4 x idle: 448 (raw, LZ4-1K), 832 (LZ4-4K), 3,040 (Deflate-1K) at L = 40; 768, 1,152, 3,360 at L = 120 | `make top-run-top_loaded_mixed TOP_BUILD=SMALL TOP_BUILD_DIR=build/top_small TOP_ARGS=+PAGES=4096` |
| Loaded read over pages of every mode together, as above (0.498 and 0.499 writes a cycle accepted), Large build at 4096 pages, worst read | raw 93, LZ4-1K 211, LZ4-4K 253, Deflate-1K 1,187, Deflate-4K 5,265 cycles at L = 40; raw 158, LZ4-1K 231, LZ4-4K 331, Deflate-1K 1,344, Deflate-4K 5,141 at L = 120 | 4 x idle: 448 (raw, LZ4-1K), 832 (LZ4-4K), 3,040 (Deflate-1K) at L = 40; 768, 1,152, 3,360 at L = 120 | `make top-run-top_loaded_mixed TOP_BUILD=LARGE TOP_BUILD_DIR=build/top_large TOP_ARGS=+PAGES=4096` |
| Loaded read, 16 outstanding, 8 of them on two LZ4-4K pages of 38 and 40 data stripes on one subchannel and 8 on LZ4-1K, raw and zero pages, writes offered at half the host bandwidth, Small build at 4096 pages, worst read of seeds 1 to 3 | LZ4-4K 694, LZ4-1K 321, raw 127 cycles at L = 40; LZ4-4K 757, LZ4-1K 424, raw 205 at L = 120 | 4 x idle: 832, 448, 448 at L = 40; 1,152, 768, 768 at L = 120 | `make top-run-top_loaded_crowded TOP_BUILD=SMALL TOP_BUILD_DIR=build/top_small TOP_ARGS=+PAGES=4096` |
| The same, Large build at 4096 pages | LZ4-4K 532, LZ4-1K 275, raw 116 cycles at L = 40; LZ4-4K 576, LZ4-1K 367, raw 179 at L = 120 | as above | `make top-run-top_loaded_crowded TOP_BUILD=LARGE TOP_BUILD_DIR=build/top_large TOP_ARGS=+PAGES=4096` |
| The same pages with the page of every new read drawn at random, a crowded one in 8 draws of 16, so that up to 15 of the 16 open reads are on the crowded pages, Small build at 4096 pages, seeds 1 to 3 | LZ4-4K 1,054 (missed), LZ4-1K 306, raw 112 cycles at L = 40; LZ4-4K 921, LZ4-1K 393, raw 197 at L = 120 | as above | `make top-run-top_loaded_crowded_drawn TOP_BUILD=SMALL TOP_BUILD_DIR=build/top_small TOP_ARGS=+PAGES=4096` |
| The same drawn reads, Large build at 4096 pages | LZ4-4K 874 (missed), LZ4-1K 111, raw 88 cycles at L = 40; LZ4-4K 886, LZ4-1K 389, raw 179 at L = 120 | as above | `make top-run-top_loaded_crowded_drawn TOP_BUILD=LARGE TOP_BUILD_DIR=build/top_large TOP_ARGS=+PAGES=4096` |
| Loaded read, 16 outstanding, 8 of them on two LZ4-4K pages of 48 data stripes stored on subchannel 0 while it alone had a slab area, DRAM at exactly L, Small build at 256 pages, worst read of seeds 1 to 3 | LZ4-4K 827, LZ4-1K 429, raw 91 cycles at L = 40; LZ4-4K 862, LZ4-1K 439, raw 177 at L = 120 | as above | `make top-run-top_loaded_one_subchannel TOP_BUILD=SMALL TOP_BUILD_DIR=build/top_small TOP_ARGS=+PAGES=256` |
| The same, Large build at 256 pages | LZ4-4K 615, LZ4-1K 293, raw 81 cycles at L = 40; LZ4-4K 674, LZ4-1K 393, raw 156 at L = 120 | as above | `make top-run-top_loaded_one_subchannel TOP_BUILD=LARGE TOP_BUILD_DIR=build/top_large TOP_ARGS=+PAGES=256` |
| One device failed in every stripe of a 40-stripe LZ4-4K slab, lines 41 to 63, added over the clean read, both shipped builds (L = 40) | 128 to 159 cycles (missed) | L + 48 = 88 | `make top-run-top_fault_lz4k_tail TOP_BUILD=SMALL TOP_BUILD_DIR=build/top_small TOP_ARGS=+PAGES=4096`, and `TOP_BUILD=LARGE TOP_BUILD_DIR=build/top_large` |
| One device failed in every stripe of a Deflate-4K slab, lines 0, 1 and 63, added over the clean read, both shipped builds (L = 40) | 134 to 153 cycles (missed) | L + 48 = 88 | `make top-run-top_fault_deflate4k_slab TOP_BUILD=SMALL TOP_BUILD_DIR=build/top_small TOP_ARGS=+PAGES=4096`, and `TOP_BUILD=LARGE TOP_BUILD_DIR=build/top_large` |
| Single-device fault in the middle data stripe of a Deflate-4K page, lines 35 and 60, added over the clean read (Small build, L = 40) | 17 and 14 cycles, with the device named or not | L + 48 = 88 | `make top-run-top_fault_deflate4k TOP_BUILD=SMALL TOP_BUILD_DIR=build/top_small TOP_ARGS=+PAGES=4096` |

Synthesis at the slow corner before placement is reported by `make synth` and `make synth-units` in the Synthesis chapter, one row per block and build. Timing at 450 MHz is not yet closed.
