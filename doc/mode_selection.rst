Mode selection
==============

Every evicted page is compressed both ways at once. The fused compressor
produces a 4 KiB LZ4 stream and a stream of four independent 1 KiB blocks
in one pass, and the encoder builds the Deflate streams of both
granularities from the histograms the compressor gathers on the way. The
encoder measures all candidates and picks the mode by the rule below,
which combines the adaptive granularity of "ZipCXL: CXL-based Main Memory
Compression at Low Performance Penalty", section 3.1, with its
entropy-coding bypass, section 3.2.

Inputs
------

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Symbol
     - Meaning
   * - S4
     - Size in bytes of the LZ4-4K block, as shaped and stored
   * - s_c
     - Size of the LZ4 block of 1 KiB chunk c, c = 0 to 3, as shaped and
       stored
   * - S1
     - s_0 + s_1 + s_2 + s_3
   * - Z4
     - Size in bytes of the Deflate-4K stream, one dynamic block with the
       codes of the "rga_enc page encoder" chapter, section "Deflate
       codes": header and symbol bits, rounded up to a whole byte
   * - Z1
     - Sum of the four Deflate-1K stream sizes, each rounded up alone
   * - mu_blk
     - ``MU_BLK`` register, unsigned 8.8
   * - mu_huff
     - ``MU_HUFF`` register, unsigned 8.8
   * - phi
     - ``PHI`` register, a fraction in 1/256 (it is an 8.8 value below 1)
   * - n
     - CRC segments per chunk for raw and 1K modes, 2^SEG_LOG2

The registers are sampled once per page, when its selection starts. All
products below are exact integer products, so the rule has no rounding.

The rule
--------

#. If all 4096 bytes of the page are zero, the mode is zero and nothing is
   stored.
#. Granularity. Choose 4K when S1 x 256 >= mu_blk x S4, which is
   r_4K / r_1K >= mu_blk. Otherwise choose 1K. Let L be S4 or S1 and Z be
   Z4 or Z1 for the chosen granularity.
#. Entropy coding. If ``DEFLATE_ENABLE`` is set, choose Deflate at that
   granularity when L x phi x mu_huff >= Z x 65536, which is
   r_Deflate >= r_LZ / (phi x mu_huff). Otherwise choose LZ4.
#. Raw. Compute E and the class of the chosen candidate, with n = 4 for
   the 4K modes and the register's n for the 1K modes. If the class is 65
   or more (equivalently m_p >= 64), store the page raw with the
   register's n.

The granularity is decided on the LZ4 sizes even when Deflate is chosen
afterwards. A frame with poisoned lines does not go through the rule and
is stored raw with n = 1 and its line-poison mask (see Storage format).
A stored page therefore never has a class above 65.

Examples
--------

The examples use the reset values (mu_blk 1.25, mu_huff 1.0, phi 0.25,
n = 4).

.. list-table::
   :header-rows: 1
   :widths: 34 46 20

   * - Sizes
     - Working
     - Mode
   * - S4 = 1200, S1 = 1520
     - 1520 x 256 = 389120 >= 320 x 1200 = 384000, so 4K. E = 1216,
       m_p = 19, class 20.
     - LZ4-4K
   * - S4 = 1300, S1 = 1560
     - 399360 < 416000, so 1K. E = 1560 + 64 = 1624, m_p = 26, class 27.
     - LZ4-1K
   * - S4 = 1200, S1 = 1520, Z4 = 280, Deflate enabled
     - 4K as above. 1200 x 64 x 256 = 19660800 >= 280 x 65536 = 18350080.
     - Deflate-4K
   * - Same with Z4 = 320
     - 19660800 < 20971520
     - LZ4-4K
   * - S4 = 4113, S1 = 4130
     - 1057280 < 1316160, so 1K. E = 4194, m_p = 66, class above 65.
     - Raw
   * - S4 = 3990, S1 = 3970
     - 1K. E = 4034, m_p = 64, class 65.
     - Raw

With the reset phi and mu_huff, Deflate is kept only when it is at most a
quarter of the LZ4 size, because its decoder is that much slower than the
channel.

Checking it
-----------

Every mode choice must equal this rule applied to the candidate sizes.
The encoder's tests check it in Python for several register settings,
with LZ4 and Deflate sizes that the reference model computes itself. The
compression-cluster test checks it for every page it stores, from the
candidate sizes at the inputs of the encoder's select stage, and inflates
every stored Deflate chunk with zlib.

At the top level, a monitor (``rga_top_mode_monitor``) is bound to every
``rga_enc``. It takes the candidate sizes and register values as the select
stage accepts a page, applies the rule and compares the mode, the segment
count, the class and the chunk lengths of the choice. It then follows the
page out of the encoder and checks that the header entry matches the
choice and that every chunk carries exactly the chosen number of bytes.
Each stored choice is written as a record for the reference checker,
which applies the rule once more in Python and compares the last record
of every page with the map table. A page that a zero-range reached after
its last eviction is read as zero and is not compared.
