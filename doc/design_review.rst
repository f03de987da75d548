Design review
=============

The architecture was reviewed before design and once more during it, by reviewers who saw only the requirements and the architecture and worked concrete cases through it. Each row gives the failing case, its severity, the fix or the reason for none, and the test or run that covers it. A row whose cover says "not built yet" names a unit or check that is still missing, and its case is listed in ``doc/testplan.rst`` for when it lands.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 30

   * - Id
     - Failing case
     - Severity
     - Fix
     - Cover
   * - R1
     - An alert during a PERF tile re-tiles the band from the retire point, so a tile still in flight retires in PERF and again in the new mode, and its outputs are written twice.
     - high
     - Separate issue and retire cursors. A mode rise re-tiles from the issue cursor, and only a rewind goes back to the retire cursor, with a new epoch.
     - ``unit/tileseq`` (rises at random tiles, exactly-once count per output), ``top/alert`` and ``top/padded_s2_narrow`` with the exactly-once and single-mode monitors
   * - R2
     - With raw INT32 output and K = 32, post-processing needs 128 cycles per tile while tiles arrive every 32, so an unthrottled hold buffer overflows.
     - high
     - Issue credits for downstream tile slots, returned once per tile.
     - ``top/raw_int32``, ``unit/tileseq``
   * - R3
     - A scrub write-back can overwrite newer data, and a partial write can hide a double-bit error under a fresh code.
     - high
     - Locked read-modify-write and read-correct-write. A merged word over an uncorrectable read is stored with a double-error syndrome folded into its check bits.
     - ``unit/spad`` (scrub racing every client on one word, double flip then partial write then read, double-bit words found by the scrub)
   * - R4
     - Depthwise TRIPLE has no lane assignment, and a mid-layer alert cannot fit 16 channels in three copies.
     - medium
     - TRIPLE uses lanes m, m+8 and m+16. Sub-banding allows two or four sub-bands.
     - Not built yet (depthwise engine)
   * - R5
     - A reset in mid-burst leaves the far end expecting beats.
     - medium
     - The AXI ports reset with the interconnect, and ``CTRL.STOP`` quiesces the block before a software reset.
     - ``unit/dma``, ``top/reset_mid``, ``top/stop_idle``
   * - R6
     - Four read lanes per feeder hold the target layer at 80 to 84% of peak.
     - high
     - Eight read lanes per feeder, prefetch, and feed bubbles instead of lost data.
     - ``top/perf_target``, ``unit/feed``
   * - R7
     - Self-test sub-passes each budgeted 4,096 cycles exceed the target.
     - medium
     - One pass is the whole sub-pass sequence.
     - Not built yet (safety unit)
   * - R8
     - The alert latency budget leaves out the feeder's buffered bytes and stalls.
     - medium
     - Fetched words carry their mode, and the budget counts a tile time as the layer's own issue interval.
     - ``top/alert`` (alert to first TRIPLE tile, including an alert in the last drain cycle), ``unit/cmd``, ``unit/tileseq``
   * - R9
     - Small channel counts starve the activation feed.
     - medium
     - Array-wide feed bubbles with a valid bit.
     - ``top/cin_small``, ``unit/feed``
   * - R10
     - A bank hash of four upper bits puts large pixel pitches into one to four banks.
     - medium
     - Bank = w[3:0] ^ w[7:4] ^ w[11:8] ^ w[15:12].
     - ``unit/spad`` pitch sweep, ``unit/feed`` pitch sweep
   * - R11
     - Chain lanes that carry the same byte have identical inputs, so synthesis merges their registers and one flip corrupts two copies of a TRIPLE output.
     - high
     - Every chain lane, skew stage and PE operand hop register is a ``chw_keep_reg`` instance that synthesis must keep.
     - Netlist check not built yet
   * - R12
     - Tiles discarded after a mismatch never return their credits, so repeated replays hang the layer.
     - high
     - The drain checker returns one credit per tile, on consumption or on discard, and the sequencer refills its credits at each layer start, when everything downstream is idle.
     - ``unit/drain``, ``unit/tileseq``
   * - R13
     - A second mode rise inside a split band loses the first restart pixel, so outputs are skipped or written twice.
     - high
     - A restart pixel for the pending half of a split band, saved with both cursors. The 8-channel groups that the depthwise engine needs are not built.
     - ``unit/tileseq`` (second rise inside a split band, rewinds to a cursor with a pending half)
   * - R14
     - A fixed reserved check byte is a valid code for some data, so about 28% of poisoned words read back as clean or corrected.
     - high
     - Fold a fixed double-error syndrome into the fresh check bits of the merged word.
     - ``unit/spad``
