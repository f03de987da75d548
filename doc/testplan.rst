Chindwin-NPU test plan
======================

The top-level testbench drives ``chw_top`` through its ports only. A class-based environment writes jobs into a memory model, pushes them through the AXI4-Lite registers and compares what the block leaves in memory with a transaction-level reference model. The model is written from the interface specification alone. Because the scratchpad is internal, every compute result is checked by storing it to memory with a ``STORE`` descriptor, and the store covers a margin around the output so that neighbouring bytes are checked as well. The hardest units also have testbenches of their own, and the properties that simulation misses most easily are proved on small slices.

Environment
-----------

The testbench lives in ``dv/``. Its file list is ``dv/tb/tb.f`` with the top module ``tb``, and it runs in the simulator and in Verilator. ``dv/tb/tb_min.f`` builds the same testbench on the reduced build. It reads ``rtl/chw_min.f``, whose parameter overrides set the ``ENABLE_TRIPLE``, ``ENABLE_INT4`` and ``ENABLE_DEPTHWISE`` parameters of ``tb``. The testbench passes them to ``chw_top`` and to the reference model, which then refuses the same descriptors, keeps DUAL for a TRIPLE request and predicts the same ``CAPS`` bits. ``dv/gls/tb_n4.f`` and ``dv/gls/tb_n8.f`` build it with an array of N = 4 or N = 8 and without the depthwise engine.

.. list-table::
   :header-rows: 1

   * - Component
     - File
     - Job
   * - Reference model
     - ``dv/model/chw_model_pkg.sv``
     - Scratchpad and memory images, 3-D strided ``LOAD`` and ``STORE``, convolution in INT8 and INT4, depthwise convolution, post-processing with the parameter fields as the specification masks them, pooling, output placement, descriptor validation, the build options, and the replays, escalations and fault records of failed attempts, with their order across two layers in flight
   * - Repair model
     - ``dv/model/chw_repair_model_pkg.sv``
     - Spare-column repair: the failing physical pairs of a pass under a map and a set of held faults, the diagnosis, the repair decision and the repair registers after each pass
   * - AXI4 memory model
     - ``dv/tb/chw_axi_mem.svh``
     - Random latency and backpressure on every channel, SLVERR and DECERR injection by address range, protocol checks
   * - AXI4-Lite driver
     - ``dv/tb/chw_axil_drv.svh``
     - Independent AW and W timing, random backpressure on B and R, a time-out on every access, a check that no response comes without a request
   * - Environment and scoreboard
     - ``dv/tb/chw_env.svh``
     - Descriptor placement, job push, completion records, memory comparison, undefined ranges of aborted jobs
   * - Coverage
     - ``dv/tb/chw_tb_pkg.sv``
     - Covergroups of the stimulus
   * - Probes and monitors
     - ``dv/tb/chw_tb_ram_probe.sv``
     - The only file that names a design module or an internal signal. It binds into the RAM wrapper to plant double-bit errors and to log the reads of chosen rows, into the scratchpad's lane ports to time reads and range events, into every PE to flip register bits, and into ``chw_top`` for the invariant monitors.
   * - Tests
     - ``dv/tests/chw_tests_pkg.sv`` and the files it includes (``chw_tests_*.svh``)
     - One class per test
   * - Fault campaign
     - ``dv/bin/fault_campaign``
     - Runs ``fault_campaign`` and ``dw_fault_campaign`` in parallel shards and combines their tallies
   * - ONNX cases
     - ``dv/onnx/gen_cases.py``
     - Independent expected outputs from onnxruntime
   * - Self-test signatures
     - ``dv/model/gen_selftest_sig.py``
     - Expected signatures of a self-test pass, written to ``rtl/safety/chw_selftest_sig_pkg.sv``

The memory model checks every burst for INCR type, 32-byte size, 1 to 16 beats, 32-byte alignment, ID 0, no 4 KiB crossing, at most 32 reads and 8 writes outstanding, and WLAST on the last beat only. Concurrent assertions in ``tb`` check that a master request or an AXI4-Lite response is held until it is accepted, and the testbench checks that every ready and valid output, ``o_irq`` and both error outputs are low while reset is held.

The scoreboard compares, for every completion record, the job id, the status, the descriptor index and, for aborted jobs, the failing address. For a bus error the expected address is the start address of the first burst that the memory model answered with an error. After an aborted job the destinations of all its descriptors are undefined, as the specification states, and the memory comparison leaves them out until they are written again.

The environment collects a record by waiting for ``o_irq``, or by polling where a test turns the interrupt check off. Once it reads a valid ``CPL_STATUS``, it clears ``IRQ_STATUS.JOB_DONE`` and ``JOB_ABORT``, reads ``STATUS`` and the rest of the record, and then writes ``CPL_POP``, so that a record that arrives after the clear sets its bit again. Every record must have raised ``o_irq`` after the previous clear took effect, unless it was already queued when that clear was written. Such records are counted from the completion queue level that the environment reads after the clear, and their interrupt is not checked, because one clear takes the bit of every record in the queue.

Random layers are drawn in two steps. The constraints of the layer class draw the shape (kernel, stride, padding, sizes and channel counts), and ``post_randomize`` then draws the output format, pooling, residual add, zero point and clamp range by their weights, and draws again where the descriptor rules or the test exclude the combination. The weights stay out of the constraints, because Verilator's solver fixes a ``dist`` value before it solves the other constraints and refuses the layer where they exclude that value. A test whose draw is refused fails at once and stops after collecting the jobs it has pushed.

Invariant monitors
------------------

Two monitors are bound into ``chw_top`` and run in every top-level test. Their findings are reported as checks when the test ends, so any test that breaks an invariant fails.

The output monitor watches the post-processing write lanes of the scratchpad (``i_pwr_req_valid``, ``i_pwr_req`` and ``o_pwr_req_ready`` of ``u_spad``). When the environment predicts a compute layer, it hands the model's output bytes of that layer to the monitor. Every start of the tile sequencer (``u_tileseq.i_start``) begins an execution. Up to two executions are open at once, because a layer starts while the one before it is still being written. An execution ends when the command processor's ``i_layer_done`` pulses, and these pulses must come in the order in which the layers started (``i_layer_done_ctx`` must name the oldest layer in flight). A start while two layers are in flight fails, and so does a start while a layer of another job is in flight. Each write is counted for the oldest open execution whose output image holds the byte. Within one execution every write must land on an output byte of the layer, carry the model's value and be the only write of that byte. When an execution ends without an abort, every output byte must have been written, and no write of its bytes may follow its done pulse. A job abort ends every open execution, and the writes of a job that completes with any status other than OK are ignored.

A restart by ``CTRL.LAYER_REPLAY`` is seen as a pulse of the command processor's ``o_layer_restart`` with ``o_restart_ctx``, which must name the newest layer in flight, or, in a design without layer overlap, as a start with the same layer id and output base right after an abort of the sequencer. A restarted execution stays open, and each of its bytes may then be written once per run of the layer, so a restarted layer is checked for values, for at most one write per run and for every byte written, but not for a single write in its last run.

The ports that follow the end, the context and the restart of a layer are bound with ``+define+CHW_TB_OVERLAP``, which every top-level file list sets (``dv/tb/tb.f``, ``dv/tb/tb_min.f``, ``dv/gls/tb_n4.f`` and ``dv/gls/tb_n8.f``). Without it an execution ends at the next start, as in a design that runs one layer at a time.

The tile monitor watches the tile commands at the sequencer output (``o_tile_valid``, ``o_tile`` and ``i_tile_ready`` of ``u_tileseq``). For a depthwise layer the monitors follow ``g_dw.u_dw`` instead: its ``i_start`` and ``i_abort`` begin and end an execution, each ``o_tag_valid`` adds the tag ``o_tag`` as a tile, and its drain lanes give the last drain cycle. These bindings are compiled with ``+define+CHW_TB_DW``, which ``dv/tb/tb.f`` sets once the design contains the depthwise engine. Within one execution and epoch, a tile sequence number must keep one mode, and every output pixel and channel must be covered by tiles of one mode. The mode of the tiles must never fall within an execution. The monitor also keeps the tiles of the running execution, the cycle of the last valid drain lane at the array output, tile starts at PE (0, 0) and the cycle of each rise of ``i_rad_alert``, which the fault and alert tests use for timing. Each tile belongs to the open execution of its tag's layer context (``ctx``). A newly started layer takes the context of its first tile. Where a tile of the retiring layer follows a tile of the issuing layer (a rewind into the retiring layer), the next tile of the issuing layer must be its first tile, at pixel 0 and channel 0. The monitor also keeps every tile taken by the feeder and every tile start at PE (0, 0) since reset, in order, the last cycle of every burst of drain lanes, the count of layers started while another was in flight, and the number of layers in flight at the last abort.

Fault injection
---------------

A probe bound into every PE flips one bit of one register on request: the activation byte hop, the weight byte hop, the product or the accumulator, at the paths given in the microarchitecture's fault injection points. A flip deposits the register's current value with one bit inverted, which the register holds until its next clocked update, as a single event upset does. The simulator deposits by a force released at once. Verilator writes the variable directly, because a force of a register in a module with 1,024 instances makes Verilator add code to every read of it in each instance, and the probes wait on their request events in ``always`` blocks rather than in loops of ``initial`` blocks, which Verilator would compile as one coroutine per instance. The flip is made at a falling clock edge, and the probe also returns the PE's operand valid flag at that moment. A flip into a PE whose valid flag is low is counted as idle. A flip into a PE that lies beyond the valid pixels or channels of the tile then starting at PE (0, 0) is counted as outside. For this count, rows hold pixels and columns hold channels, with TRIPLE taking a pixel per row pair and DUAL and TRIPLE a channel per column pair.

A second probe, bound into ``chw_top`` with the depthwise monitor, flips one bit of the window, weight, product or accumulator register of one of the 32 depthwise lanes, at ``g_dw.u_dw.g_lane[l].u_lane.win_r``, ``wgt_r``, ``prod_r`` and ``acc_r`` (72, 72, 144 and 32 bits).

A third probe, bound into every ``chw_keep_reg``, flips one bit of the register's ``q_r`` by its instance path below ``chw_top``. The mode tests use it on the feeder's chain and skew registers, ``dw_stream_flip`` on the step control copies of the depthwise stream, and the self-test control tests on the three registers that hand the array to the self-test (see "Safety unit" in ``doc/microarchitecture.rst``): the pass-active register ``u_safety.u_active``, the grant ``u_cmd.u_st_grant`` and the clear source ``u_safety.u_clear``. A test fails where a named register has no probe or more than one.

A probe bound into ``chw_top`` deposits another mode in the feeder's route mode register (``u_feed.op_mode_r``) at a chosen operand, for ``feed_mode_flip``. Two further probes hold a stuck-at bit on a PE register or on a drain lane into the drain checker by depositing it after every rising edge, for ``selftest_stuck`` and the repair tests (see "Spare-column repair" below).

``fault_inject``, ``fault_campaign``, ``feed_mode_flip``, ``dw_fault_inject`` and ``dw_fault_campaign`` hold the fault-rate level off (``FAULT_WINDOW`` 0), so that every DUAL flip is compared and none is voted after the level has raised the layer to TRIPLE.

Running
-------

Every test is selected with ``+test=NAME``. The seed is the simulator's ``--seed`` or ``+seed=N``. ``+max_cycles=N`` sets the cycle watchdog (2,000,000 by default). Some entries of ``dv/tests.list`` set a limit of their own. ``top/overlap_chain`` has 75,000 cycles, so that a mutant that stalls it (mutant 43) meets the watchdog early. A test prints its progress and ends with one line ``N passed, M failed``. Any failed check also raises ``$error``, so the run exits non-zero.

The ONNX cases are generated into ``build/dv/cases`` by ``dv/onnx/gen_cases.py`` before ``onnx_cases`` or ``onnx_model`` runs. Convolution cases are listed in ``cases.lst`` and depthwise cases, made with ``group`` equal to the channel count, in ``cases_dw.lst``. ``+cases=DIR`` points the testbench elsewhere.

``make fault_campaign`` runs the large fault campaign outside CI. It starts 16 shards of the ``fault_campaign`` and ``dw_fault_campaign`` tests and 8 shards of ``fault_campaign_map`` (the PE array's shards again with a repair map in use) on ``dv/tb/tb.f`` with fixed seeds, ``CAMPAIGN_JOBS`` at a time (``TEST_JOBS`` or one per core by default), the DUAL and TRIPLE shards first, and writes their logs to ``build/fault_campaign``. The PE array gets 200 PERF flips per class and 52 per class in DUAL and in TRIPLE, half of them with INT8 and half with INT4 operands. The depthwise lanes, which take INT8 only, get the same numbers. The script combines the flip lines of the logs, once for the shards without a map and once for those with a map. It fails when a shard fails, ends without its summary line, or leaves a class short of 200 PERF flips or 50 DUAL or TRIPLE flips, and it prints, with 95% Wilson score intervals, the PERF vulnerability of each class (for both operand formats together and for each alone), the share of DUAL flips that were detected and replayed, the share of TRIPLE flips that were outvoted, and, when no shard found a wrong output, the upper bound on the share of DUAL or TRIPLE flips that escape. ``dv/bin/fault_campaign --combine`` combines the logs already there without running anything, for example after a run was stopped.

Top-level tests
---------------

Every top-level test runs with both invariant monitors. The lists that each test is on are given under "Test lists".

Layers, transfers and throughput
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - Stimulus and checks
   * - ``smoke``
     - One ``LOAD`` of input, weights and parameters in a single run, an INT8 3x3 convolution in PERF mode, one ``STORE``
   * - ``random_layers``
     - Random layers within the specification's limits, 16 by default (``+layers=N``), queued one to four jobs at a time: every kernel size, both strides, padding, INT8 and INT4, all output formats, pooling, residual add and clamps, with fast, default and slow memory timing drawn for each group
   * - ``random_xfer``
     - Random 3-D strided ``LOAD`` and ``STORE`` transfers at any alignment on both sides, 24 by default (``+xfers=N``), every third under slow memory timing
   * - ``int4_odd``
     - INT4 operands with odd ``C_IN`` (1 to 63) and ``C_OUT``, a non-zero pad nibble, INT4, INT8 and INT32 outputs, 3x3, 1x1 and 5x5 kernels at both strides
   * - ``cin_small``
     - ``C_IN`` of 1, 3 and 12 with 1x1, 3x3 and 7x7 stride-2 kernels
   * - ``kernel_sweep``
     - Square kernels 1x1 to 7x7 at stride 1 and 2, padding on each side alone and on all sides, and two rectangular kernels
   * - ``pool``
     - Max and average pooling, 2x2 and 3x3, stride 1 and 2, with INT8 and INT4 operands and outputs
   * - ``residual``
     - Residual add with several zero points and scales, ReLU and ReLU6 bounds, an INT4 output and residual with 2x2 pooling
   * - ``raw_int32``
     - INT32 outputs of layers with K = 32 (1x1 INT8, 2x2 INT8 and 1x1 INT4) and a residual layer with K = 32, each while a concurrent ``LOAD`` in the same job competes for the scratchpad banks
   * - ``perf_target``
     - The target layer (3x3, stride 1, 64 to 64 channels, 28x28 outputs, INT8) resident in the scratchpad, with fast memory timing. ``PERF_JOB_CYCLES`` of a job holding only the layer must be at most 33,205 cycles (85% of the 28,224 peak MAC cycles), the testbench's own count from the first descriptor read to ``o_irq`` must be at most 33,207 cycles and agree with the register within 16 cycles. It runs with four base alignments of inputs and weights and six pixel pitches from 64 to 648 bytes, nine placements in all, and checks the outputs each time. ``+perf_first=N`` and ``+perf_runs=M`` run placements N to N + M - 1 alone, so that ``dv/tests.list`` runs the nine as three tests of three (``top/perf_target``, ``top/perf_target_p3`` and ``top/perf_target_p6``).
   * - ``onnx_cases``
     - Layers from onnxruntime: ``ConvInteger`` outputs as raw INT32 must match exactly, ``QLinearConv`` outputs as INT8 within one LSB, INT4 data packed with ml-dtypes
   * - ``onnx_model``
     - The same cases and the depthwise cases on the reference model alone, which checks the model against onnxruntime without the design

Errors, queues and resets
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - Stimulus and checks
   * - ``err_desc_read``
     - SLVERR and DECERR on the read of the first and of a later descriptor of a job, then recovery with ``CTRL.RESUME``
   * - ``err_load``
     - SLVERR and DECERR on a read beat of a ``LOAD``, under default and slow memory timing, each followed by ``CTRL.RESUME``, then a recovery layer
   * - ``err_store``
     - SLVERR and DECERR on the write response of a ``STORE``, under default and slow memory timing, each followed by ``CTRL.RESUME``, then a recovery layer
   * - ``err_desc``
     - Each descriptor validation rule of a layer descriptor on its own, and ``LOAD`` descriptors with a zero run length or count, each with status ``DESC_ERROR``, the index and the descriptor address. The model must refuse every mutated descriptor as well.
   * - ``err_range``
     - A ``LOAD``, a ``STORE`` and a layer output that run past the end of the scratchpad, with status ``RANGE_ERROR`` and a failing address at or above 0xC0000, then recovery
   * - ``queue_full``
     - A zero-count push and a push to a full queue: SLVERR, ``IRQ_STATUS.QUEUE_REFUSED``, ``o_irq``, ``CNT_QUEUE_REFUSED`` and its clear, then the eight queued jobs
   * - ``ecc_double``
     - A double-bit error in one weight row of every bank must abort the layer with ``POISON`` and a scratchpad address in that row, count in ``CNT_ECC_UNCORR``, pulse ``o_err_uncorrectable`` and set ``STATUS.HALTED``. The layer then runs again after a reload.
   * - ``reset_mid``
     - Reset alone at four points of a running job with the memory model reset alongside, an ``ID`` read in the first cycle after reset, empty queues, then a full job
   * - ``stop_idle``
     - ``CTRL.STOP`` during traffic, ``STATUS.IDLE`` with nothing outstanding and no new burst, then continuing, and a second time resetting and running a new job
   * - ``stop_fetch_idle``
     - ``CTRL.STOP`` written as the next register write after the push of a job of one 64-byte ``LOAD``, 0, 1, 2, 3, 5, 10, 20 and 40 cycles after it, so that it meets each stage of the descriptor fetch, with a fixed memory latency of 8 cycles and no AXI4-Lite delays. Each case starts from reset. A counter of AR and AW handshakes against the last R beat and the B response marks the cycle in which the bus goes quiet. ``STATUS.IDLE`` must read 1 within 200 cycles of it and never while a transaction is outstanding, and no AR or AW handshake may follow it in the 300 cycles that ``STOP`` is held. After ``STOP`` is cleared the job must end OK with the model's results. A job whose four descriptors straddle a 4 KiB page gets ``STOP`` as soon as the AR of the first descriptor burst is seen, and the test prints how many descriptor bursts were accepted before it. In two cases the block is reset once ``IDLE`` reads 1, with nothing outstanding, and a clean job follows.
   * - ``stop_sweep_read``, ``stop_sweep_write``
     - ``CTRL.STOP`` aimed at 0 to 60 cycles after each AR handshake and last R beat (``read``), and each AW handshake, first W beat and B response (``write``), in jobs of two ``LOAD`` and two ``STORE`` descriptors of 2,500 to 5,000 bytes, contiguous and strided, with two more jobs queued. Memory latency is 8 to 48 cycles, R is presented in 60% of cycles and B in 50%. The memory model holds the aimed event back and lets it through so that the write of ``STOP`` acts the set number of cycles later, and the test retries until that offset is reached. A watch at the ports judges every ``STATUS`` read: ``IDLE`` may read 1 only where, in some cycle of the read, no AR or AW is outstanding or presented, no W burst is open and no layer is in flight, and with ``STOP`` set it must read 1 once that has held for 64 cycles. No AR or AW may be presented more than 2 cycles after ``STOP`` acts, or after the bus went quiet, and no job may be taken. ``STOP`` is held 24 cycles after ``IDLE`` reads 1 and then cleared. Every job must end OK and memory must match the model.
   * - ``stop_sweep_scrub``
     - As ``stop_sweep_write`` with the scrub every 4 cycles in both alert states, one event kind per offset in each of two rounds, so that every offset from 0 to 60 is reached after one kind or another
   * - ``stop_sweep_conv``, ``stop_sweep_dw``
     - Jobs of a ``CONV`` (3x3, 8x8 pixels, 32 to 32 channels) or a ``DWCONV`` (3x3, 12x20 pixels, 48 channels) with resident operands and a ``STORE`` of its outputs. ``STOP`` is aimed at 0 to 60 cycles after the last beat of the job's descriptor read and at ten offsets from 80 to 800 cycles, which meet the layer's start and its computing, with the checks of ``stop_sweep_read``. The test prints where each ``STOP`` met the layer.
   * - ``stop_sweep_queue``
     - A queue of five jobs whose descriptors straddle a 4 KiB page, each of two ``LOAD`` and three ``STORE`` descriptors, the last one line long. ``STOP`` is aimed at 0 to 60 cycles after each descriptor AR handshake, each last beat of a descriptor read and each rise of ``o_irq`` for a completion record, the last by holding the B response of the job's last ``STORE``, with the checks of ``stop_sweep_read``.
   * - ``stop_sweep_selftest_start``, ``stop_sweep_selftest_end``
     - ``STOP`` aimed from 4 cycles before to 60 cycles after the ``o_irq`` rise of a job whose record a requested self-test pass follows, with a job queued behind the pass (``start``), and from 10 cycles before to 60 cycles after the end of a pass with a job pushed during it (``end``). Besides the checks of ``stop_sweep_read``, with ``STATUS`` read every 16 cycles until the pass ends in the ``start`` form, the queued job must end OK, the pass must run once to its end without ``FAIL``, ``TIMEOUT`` or ``ABANDONED`` and within 4,096 cycles, and no pass and job may be active together. Each entry runs part of the offsets.
   * - ``stop_sweep_reset``
     - The stop-then-reset procedure after ``STOP`` aimed at each kind of traffic above: reset once ``IDLE`` reads 1, which must find nothing outstanding or presented on the bus, then a job of a ``LOAD`` and two ``STORE`` descriptors that must end OK
   * - ``stop_meet``
     - ``STOP`` written together with ``RESUME``, and with ``RESUME`` and ``FLUSH``, while halted with two jobs queued, ``STOP`` with ``FLUSH`` aimed at an AR handshake of a running job with two queued, pushes while ``STOP`` is set, ``STOP`` with ``ENABLE`` clear and then both clear, and ``STOP`` aimed at the failing burst of a ``LOAD`` or ``STORE`` answered with SLVERR and at the descriptor read of a job whose second descriptor fails validation. Halted, flushed and stopped states must take no job and issue no burst for 200 to 2,000 cycles, aborted jobs must end with ``BUS_ERROR`` or ``DESC_ERROR`` and halt the block, and every other job must end OK.
   * - ``range_load_tail``
     - A ``LOAD`` of 16 or 9 bytes to 0xBFFF8, of 8 bytes to 0xBFFFC and of 200 bytes to 0xBFFF8, each alone after reset, with a memory latency of 0 and with random latency. Each must end with ``RANGE_ERROR``, index 0 and failing address 0xC0000, and a clean ``LOAD`` and ``STORE`` must follow ``CTRL.RESUME``.
   * - ``range_xfer_index``
     - A job of a ``LOAD`` of 8 bytes to 0x100, a ``LOAD`` of 16 bytes to 0xBFFF8 and a ``STORE`` of 8 bytes from 0x100, at a latency of 0 and with random latency. It must end with ``RANGE_ERROR``, index 1 and address 0xC0000, with no AW handshake of the ``STORE``, and a clean job must follow.
   * - ``range_conv_tail``
     - A 1x1 ``CONV`` of 6x9 output pixels of 8 INT8 channels (``OUT_PITCH`` 8) placed so that the last 1, 2 or 3 output words lie at and above 0xC0000, and one of 12 channels (``OUT_PITCH`` 16) whose last pixel straddles 0xC0000. Its operands are loaded by a job of their own, so the layer is descriptor 0. At a latency of 0 and with random latency, each must end with ``RANGE_ERROR``, index 0 and address 0xC0000, and a clean job must follow.
   * - ``random_init``
     - A job after starting from a random register state (run with the simulator's two-state random start on ``chw_top``), with ``o_irq`` and both error outputs known after reset
   * - ``ecc_partial_double``
     - A double-bit error planted in one weight word (the first of channel 1) as a ``LOAD`` writes it whole, then, in one job, a ``LOAD`` of 1, 3 or 7 bytes into that word and a layer with ``WAIT`` that reads it, for three layers. The job must end with ``POISON``, index 1 and the word's address, ``CNT_ECC_UNCORR`` must grow, ``o_err_uncorrectable`` must pulse and ``ECC_ADDR`` must name the word with bit 31. The layer then runs clean once the word has been written whole.
   * - ``ecc_abort_address``
     - The failing address where two errors meet. A layer whose input starts at 0xC0000, past the scratchpad, and whose first weight row is poisoned must end with ``RANGE_ERROR`` and a word of its input, or with ``POISON`` and an address in that row, and the model must predict ``RANGE_ERROR``. A layer that reads a poisoned weight row while a ``LOAD`` beside it without ``WAIT`` writes 3 bytes into each word of four other poisoned rows, at fixed memory latencies of 2 to 42 cycles, must end with ``POISON`` and an address in the weight row, and the test prints whether ``ECC_ADDR`` names a partial write afterwards. The same ``LOAD`` beside a clean layer must leave the job OK, because a partial write is not a read. A clean layer follows.
   * - ``queue_records_full``
     - Eight jobs of a small layer fill the completion queue, and two more must wait in the job queue (``STATUS`` with two queued jobs, eight records and ``BUSY`` low, and no layer start). The alert rises while they wait. After one ``CPL_POP`` exactly one layer must start, in TRIPLE, and the rest run one pop at a time until both queues are empty. Then ten tiles at ten new positions of a DUAL 3x3 layer fail by an accumulator flip, each after the replay of the one before, with no fault record popped. ``CNT_REPLAY`` must grow by 10 with no escalation or uncorrectable tile, eight fault records of the layer in DUAL must be queued in tile order, ``CNT_FAULT_DROPPED`` must read 2, ``IRQ_STATUS.FAULT`` must be set and the results must equal the model.
   * - ``record_pop_race``
     - With one and with seven older records queued, one more job of a small layer is pushed, and ``CPL_POP`` is written once, at each cycle from 8 cycles before to 6 cycles after the rise of ``o_irq`` for the new record (measured in a run without a pop). In every run the oldest record must go and the new one stay, so the queue level and the records that follow, in push order, must match. AXI4-Lite writes have no random delay.
   * - ``fault_pop_race``
     - Eight failed tiles at new positions of a DUAL layer fill the fault queue, and ``FAULT_POP`` is written once, at each cycle from 10 cycles before to 6 cycles after the record of a ninth failure (measured in a first round from its flip to ``o_irq`` with ``IRQ_ENABLE.FAULT``). In every round the records kept and dropped must add up to eight, at most one dropped, and the kept records must be in tile order. Over the rounds the ninth record must be stored at least once and dropped at least once.
   * - ``flush_read_ahead``
     - ``CTRL.FLUSH`` of a job pushed during a self-test pass, after its first descriptor may have been read ahead, and of a job queued behind a running job, each followed by a push of another job, at a new descriptor address and at the flushed job's address with new contents. Only the kept job may run, with its own descriptors and the model's results, the pass must be clean, and no queued job, record, ``BUSY`` or ``HALTED`` may remain. Then ``STOP`` is set during a pass and a job is pushed. No bus read may issue while ``STOP`` holds, past the end of the pass, and the job must run once ``STOP`` is cleared. No pass and job may be active in the same cycle.
   * - ``range_residual_poison``, ``range_input_poison``, ``range_weight_poison``, ``range_param_poison``, ``range_dw_input_poison``, ``range_residual_overlap_poison``, ``range_readers_poison``
     - A layer that reads past 0xBFFFF while every other operand lies in range: its residual rows (``RES_BASE`` from the parameter header), its input rows, its last weight vectors, the last entries of its parameter table, the input rows of a depthwise layer, and the residual rows of a layer that starts without ``WAIT`` behind a 3x3 layer still in flight. Each case runs in five variants of shape (1x1, 3x3 and 7x7 stride-2 kernels, one or two channel bands) and memory timing, alone or beside a ``LOAD`` of 2 to 12 KiB without ``WAIT``, so that the abort meets reads in flight at different points (``+variant=N`` runs one). The job must end with ``RANGE_ERROR``, the layer's index and a failing address that is a multiple of 8 within the part of the tensor at or above 0xC0000. After ``CTRL.RESUME`` a ``LOAD`` of 32 bytes must complete with ``OK``, and a 3x3 residual layer, and for the depthwise case a depthwise layer, must give the model's results, so that a poison flag or read data left over from the aborted layer fails the test. ``range_readers_poison`` runs every case in turn.
   * - ``residual_pitch_low``
     - 1x1 residual layers of 6x9 to 9x9 outputs, with ``RES_MULT`` / 2^``RES_SHIFT`` = 1 and no clamp, whose parameter header holds ``RES_PITCH``, ``RES_ROW_PITCH`` or ``RES_BASE`` with bits 2:0 between 1 and 7, each alone and in two combinations. The results must equal the model's, which drops those bits, and the model must give the same bytes for the header with the bits clear. A design assertion that fires on these inputs fails the test, as in every test.
   * - ``ignored_fields``
     - Fields that the specification ignores. ``ID`` is read at offsets 0x001 to 0x003, ``ALERT_HOLDOFF`` is written at 0x05B and read at its four offsets, and a job is pushed through ``JOB_ADDR_LO``, ``JOB_ADDR_HI`` and ``JOB_PUSH`` at offsets with bits 1:0 set and its record read at such offsets. Three jobs pushed with ``JOB_ADDR_LO`` bits 5:0 set must run from the aligned address, and a job whose second descriptor fails validation must report that descriptor's aligned address. A residual ``CONV`` and a residual ``DWCONV`` (default build) run once with random values in every reserved bit of every descriptor and once with random values outside the parameter table's fields (``RES_SHIFT`` and ``SHIFT`` bits 7:6, ``RES_BASE`` and ``RES_ROW_PITCH`` bits 31:20, and the bytes that hold no field), and must give the model's results.
   * - ``range_tail_xfer``
     - ``STORE`` descriptors whose last 1 to 3 source words, a straddling word or one byte lie at or above 0xC0000, and 3-D ``LOAD`` and ``STORE`` descriptors whose last row, last run or last inner run lands beyond, each as the second descriptor of a job of four. Each must end with ``RANGE_ERROR``, index 1 and the failing address of the first out-of-range word in transfer order, with no data burst of the later descriptors and memory equal to the model.
   * - ``range_tail_conv``, ``range_tail_dw``
     - ``CONV`` and ``DWCONV`` layers whose last access alone lies beyond 0xBFFFF: outputs in INT8, INT32 and INT4, two channel bands, stride 2, the four poolings, and input, weight, parameter and residual reads. Each must end with ``RANGE_ERROR``, the layer's index and an out-of-range word it touches, with exactly one layer started and the written window equal to the model outside the bytes of the layer's channels.
   * - ``range_tail_exact``
     - The same kinds of access ending exactly at 0xBFFFF, with pitch slack and padding beyond the end, must all end OK.
   * - ``range_tail_jobs``
     - A job whose last access lies beyond 0xBFFFF with a second job queued, in seven variants. The first job must end with its own record and the block halt with the second job queued and none of its operand reads issued. After ``CTRL.RESUME`` the second job must end OK with the model's results.
   * - ``range_tail_resume``
     - ``CONV``, residual, pooled, ``DWCONV`` and residual ``DWCONV`` layers aborted by a read or write beyond 0xBFFFF, each followed by ``CTRL.RESUME`` and at once by a ``LOAD``, a ``CONV`` or a ``DWCONV`` job, which must end OK with the model's results.
   * - ``range_tail_ignored``
     - Fields that the specification ignores, set and clear: the INT4 bit, ``MIN_MODE``, ``LAYER_ID`` and bits 15:8 of transfers, ``PAD_VALUE[7:4]`` in INT4, the high nibble after an odd ``C_IN``, a residual header with ``RES_EN`` clear, residual bits 2:0 on ``DWCONV`` layers and at the end of the scratchpad, ``JOB_ADDR_HI[31:8]``, ``JOB_PUSH[31:24]`` and the ``CTRL`` bits without a field. The results must be equal.

Modes, faults and the alert
~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - Stimulus and checks
   * - ``modes``
     - The same results with ``MIN_MODE`` PERF, DUAL and TRIPLE, with ``MODE_FLOOR`` DUAL and TRIPLE, and with a radiation alert in mid-layer (a 24x24 layer, ``+modes_alert_size=N`` sets another size), the expected ``STATUS.EFF_MODE`` while busy, and no mismatch counted
   * - ``fault_inject``
     - A 3x3 layer of 12x12 outputs, 32 to 32 channels, with INT32 outputs resident in the scratchpad, run once per flip in PERF, DUAL and TRIPLE. Each run flips one random bit of one class in a random PE at a random cycle while tiles compute. ``+injections=N`` sets the flips per class and mode (6 by default). PERF counts, per class, the flips that corrupted at least one output (four bytes counted as one output) and prints the vulnerability and the wrong outputs per corrupting flip. This is a measurement, not a check. DUAL requires that no wrong byte is written, that a counted mismatch comes with a replay and a fault record of mode DUAL and the layer's id, and that nothing escalates or is uncorrectable. TRIPLE requires no wrong byte, no replay and no uncorrectable tile, and counts the flips that raised ``CNT_VOTE_CORR``. Each mode ends with a store and a memory comparison.
   * - ``fault_campaign``
     - The flips of ``fault_inject`` in larger numbers, on a 3x3 layer of 32 output channels with INT32 outputs and a reduction length of 144, with 16 INT8 input channels (``+format=int8``) or 31 INT4 input channels (``+format=int4``). The layer has 8x8 outputs in PERF, 4x8 in DUAL and 4x4 in TRIPLE, two full tiles in each mode, so that every PE holds operands and a flip may land on either side of the tile boundary. ``+modes=MASK`` picks PERF (1), DUAL (2) and TRIPLE (4), ``+perf_flips=N`` and ``+redundant_flips=N`` set the flips per class. Each flip hits a random bit of a random PE at a random cycle of its own layer execution. PERF counts the flips that wrote at least one wrong output. DUAL requires a replay and a fault record for every flip that counted a mismatch, no escalation, and no wrong byte written. TRIPLE requires no mismatch, no replay and no wrong byte. Every mode ends with a store and a memory comparison. The test prints one tally line per mode and class, and the PERF vulnerability with its 95% Wilson score interval. It runs in ``make fault_campaign`` only, not from ``dv/tests.list``.
   * - ``feed_mode_flip``
     - One upset of the feeder's route mode register per layer, deposited at the 72nd operand of the first tile (half the reduction length of 144), in four 3x3 layers of 16 input and 32 output channels with INT32 outputs (4x4 outputs in TRIPLE, 4x8 in DUAL): TRIPLE to the unused code 3, TRIPLE to PERF, DUAL to code 3 and DUAL to PERF. No layer may write a wrong byte, escalate or count an uncorrectable tile, and memory must equal the model. A flip to code 3 must be replayed, because every lane then fails its parity check. DUAL to PERF must count a mismatch and a replay, because the copies of column pair 0 receive the weights of channels 0 and 1. TRIPLE to PERF must be voted or replayed. Every replay must leave a fault record in the layer's mode. The test turns off the monitor assertions that a chain lane and a PE compute one tile in one mode after the first flip, because the upset breaks them on purpose.
   * - ``replay_escalate``
     - A DUAL layer. An accumulator flip in PE (0, 0) fails its second tile, a second flip fails the replay, which must then run in TRIPLE, and flips in all four PEs of quad (0, 0) make the three copies of the TRIPLE replay differ. The job must end with status ``MISMATCH``, index 0 and address 0. ``CNT_REPLAY`` must grow by 2, ``CNT_ESCALATE`` and ``CNT_UNCORR_TILE`` by 1, ``CNT_MISMATCH`` by at least 3, ``o_err_uncorrectable`` must pulse, and three fault records of modes DUAL, DUAL and TRIPLE with the layer's id must be queued. The next job must then run normally.
   * - ``layer_replay``
     - ``CTRL.LAYER_REPLAY`` set and a PERF layer raised in mid-layer by the alert, by ``MODE_FLOOR`` and by the alert again. The layer must restart once, its last execution must start at pixel 0 and channel 0 with every tile in the new mode, and results must equal the model. The output monitor counts writes per execution, and the test prints how many output bytes both executions wrote.
   * - ``alert``
     - Nine layers with tile times from 32 to 600 cycles: INT4, stride 2, max and average pooling, a residual add, and a layer that starts in DUAL. The alert rises at three random cycles while tiles issue, and the latency from the rise of ``i_rad_alert`` to the first TRIPLE tile taken by the feeder must not exceed the tile time, max(K, 32), plus 100 cycles. The alert also rises in the last drain cycle of each layer (aimed from a clean run and retried until it lands), and the next layer must start in TRIPLE. Six runs raise the alert 1 to 6 cycles before a layer starts, aimed from the last read beat of the layer's descriptor and no earlier than that beat, and a layer whose alert came at least 4 cycles ahead must start in TRIPLE. With ``ALERT_HOLDOFF`` at 6,000 cycles, an alert that falls inside a layer leaves that layer in TRIPLE, a layer starting inside the hold-off runs in TRIPLE, and a layer starting after it runs in PERF. The worst latency is printed.
   * - ``padded_s2_narrow``
     - A padded 3x3 stride-2 layer of 12x11 outputs (132 pixels) with 40 or 24 output channels, so that the last TRIPLE tile is partial in pixels and channels. It runs from PERF and from DUAL with an alert in mid-layer, and in TRIPLE throughout. The last tile must be TRIPLE and partial, and results must equal the model.
   * - ``padded_s2_dual``
     - The same padded 3x3 stride-2 layer with 40 output channels, and a padded 3x3 stride-2 ``DWCONV`` layer of 5x21 outputs and 20 channels, each run in DUAL throughout (``MIN_MODE`` DUAL) and from PERF with an alert (``ALERT_MODE`` DUAL) in mid-layer. The last tile must be a DUAL tile with ``layer_last`` that is partial in pixels or channels (4 pixels by 8 channels, and 21 pixels by 4 channels), and the results must equal the model.

Mode changes
~~~~~~~~~~~~

The ``mode_`` tests stop the scrub and hold the fault-rate level off (``FAULT_WINDOW`` 0), so that run-to-run timing repeats and only the planted mismatches act. Further monitors in ``dv/tb/chw_tb_ram_probe.sv``, which the self-test and scrub tests use as well, watch the ports of the units named in the microarchitecture: the mode state (``o_mode_state``), flush (``o_flush``) and layer abort of the command processor, the rewind, escalation and uncorrectable outputs of the drain checker, the tile handshake of the sequencer, the self-test's ``o_st_active`` and the scratchpad's ``o_scrub_sweep``. The state monitor records every state change with its cycle and fails a test where a tile is taken in DRAIN or REGROUP or where the state leaves the five states.

Tests aim an event at a state by the cycle. Where an event reaches the state machine a fixed number of cycles after a pin (the alert reaches the effective mode about four cycles after ``i_rad_alert``), the test measures the timing in a first run and moves the event until the monitor shows that it met the wanted state, with a limited number of tries. A test fails when no try met the state. ``mode_rise_rise`` and ``mode_last_tile`` aim by cycle counts measured in an earlier run of the same job, so a change of the design's timing between runs can make them miss a state, and they then fail with a message that names it. ``mode_alert_last_drain``, ``mode_alert_boundary``, ``selftest_push_start`` and ``overlap_faults`` aim instead from an event watched in the same run (the first result of a tile on the drain lanes, or a tile start at PE (0, 0)) and check where the event landed.

The ``mode_`` tests stop the scrub through ``SCRUB_INTERVAL`` alone, so while the alert level is high it still runs every ``SCRUB_INTERVAL_ALERT`` cycles (64 from reset) and can move feed timing by a few cycles. ``selftest_push_start`` and ``selftest_clear_step`` stop that scrub as well.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - Stimulus and checks
   * - ``mode_walk``
     - Rises from PERF to TRIPLE and from DUAL to TRIPLE by the alert, from PERF to DUAL by ``MODE_FLOOR``, and with 32-cycle tiles. Each must make exactly one walk RUN, QUIESCE, DRAIN, REGROUP, RESUME, RUN with one flush pulse in REGROUP. ``STATUS.MODE_STATE``, read as fast as the bus allows during the walk, must show only states in that order and at least one state other than RUN, and must read RUN at rest and after reset. The last tile must be in the new mode, and the results must equal the model.
   * - ``mode_rise_rise``
     - A rise to DUAL by ``MODE_FLOOR``, written at a fixed cycle of the layer with no bus delay, and a second rise to TRIPLE by the alert, aimed from a run with the first rise alone so that the second rise meets QUIESCE, DRAIN and REGROUP of the first, each at least once. The monitor classes each rise by the state of the cycle in which the effective mode rose. It sees the rise on ``o_eff_mode``, and where QUIESCE begins in the same cycle as that output's first rise, it takes ``o_eff_mode`` to follow the state machine's rise by one cycle and classes by the state a cycle earlier. A second rise in QUIESCE or DRAIN must give one mode change, one in REGROUP two, and neither may issue a DUAL tile. The layer must end in TRIPLE with the model's results and the state back in RUN.
   * - ``mode_replay_regroup``
     - A DUAL 1x1 layer with 32-cycle tiles, an accumulator flip in its second tile (a rewind) and, in a second case, a further flip in the replay (a mismatch on the replay itself, which escalates). The alert is aimed at the cycle of the recovery event, measured in a run without it, with leads that make the event meet QUIESCE and DRAIN. REGROUP starts a fixed time after the feed of a tile ends, so the test lengthens the tiles (``C_IN``) by the distance it measured between REGROUP and the event until the two meet. Every rewind must come with one ``CNT_REPLAY`` count and one fault record, every escalation with one ``CNT_ESCALATE`` count, a second failure of a DUAL tile must escalate, no tile may be uncorrectable, and the job must end OK with the model's results and the last tile in TRIPLE.
   * - ``mode_last_tile``
     - The alert aimed, from a clean run and then by the distance measured in each further run, so that the rise is first seen in the cycle in which the layer's last tile is handed over, the last cycle of RUN. The layer must then finish in PERF with the model's results, the state must return to RUN, and the next layer must start in TRIPLE.
   * - ``mode_abort_drain``
     - A layer with a ``STORE`` beside it whose write responses are held back and then released with SLVERR when the alert's walk enters QUIESCE, so that the abort follows in DRAIN. The job must end with ``BUS_ERROR``, index 1 and the burst's address, the layer abort must meet DRAIN, or the first cycle of a RUN entered straight from DRAIN, at least once in four tries, the state must return to RUN with ``STATUS.BUSY`` low, and the next job must run in PERF with the model's results.
   * - ``mode_reset``
     - A reset in RUN, QUIESCE, DRAIN, REGROUP and RESUME, each entered from an alert in mid-layer, with ``ID`` read in the first cycle after the reset, ``STATUS`` showing RUN and empty queues, and a full job in PERF afterwards. Each reset lasts 1 to 12 cycles, drawn for each state and printed. ``+reset_min`` and ``+reset_max`` narrow the draw, and ``mode_reset_r1`` resets for one cycle in every state, the length at which a check that spans a clock edge sees the values from before the reset. Every assertion and cover point of ``rtl/`` that spans an edge (``|=>``, ``##``, ``$past``, ``$stable``) therefore requires the sampled reset high wherever a value from before a reset of one or two cycles could reach it, in its antecedent or through ``$past(i_rst_n)``.
   * - ``mode_alert_last_drain``
     - The alert in the last drain cycle of the second and of the third tile of a layer with 288-cycle tiles. The test watches the array's drain lanes for the tile's first result and raises ``i_rad_alert`` 3(N/2 - 1) cycles later, when the drain timing puts the tile's last result on the lanes, and checks the aim against the end of that tile's burst of drain lanes. The alert must land in both tiles, and the first TRIPLE tile must follow within one tile time plus 100 cycles, with one full walk.
   * - ``mode_skew_flush``
     - Three walks in which a data bit of every chain and skew register of the feeder is flipped in REGROUP, before the flush. In RESUME every one of these registers must be clear, no counter may move, and the results must equal the model.
   * - ``mode_parity_escalate``
     - A PERF layer with 288-cycle tiles, 32 pixels by 32 channels each, run twice. Halfway through its second tile at PE (0, 0), one of the low eight bits of a chain or skew register of the feeder (the registers of 9 and 13 bits) is flipped, in every such register in the first run and in one drawn at random in the second, so that the tile fails its lane parity check. Flips of the same kind are planted again halfway through the replay, which must be a PERF tile at the same position. The replay after that must be a DUAL tile, and every later tile of the layer must be DUAL. ``CNT_REPLAY``, ``CNT_ESCALATE`` and ``CNT_UNCORR_TILE`` must grow as the reference model gives for two failed attempts at a PERF position (2, 1 and 0), and the drain checker must raise exactly that many rewinds and escalations. Two fault records must be queued, in the model's modes (PERF, PERF), with the layer's id and with row, column and count zero as for a parity error. ``CNT_MISMATCH`` must grow by one plus the further count of each record, ``CNT_VOTE_CORR`` must not move, ``IRQ_STATUS.FAULT`` must be set and ``o_err_uncorrectable`` must not pulse. The mode state machine must make one full walk with one flush in REGROUP. The job must end OK with the model's results, and the next layer must run in PERF, because the fault level ends with the layer. This test aims at ``c_escalate_dual``.

Depthwise engine
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - Stimulus and checks
   * - ``dw_random``
     - Random depthwise layers, 15 by default, in PERF, DUAL and TRIPLE in turn: stride 1 and 2, padding of 0 or 1 on each side, output widths up to 45, channel counts from 1 to 75 that are not multiples of 8, every output format, pooling, residual add and clamps. Every mode must have run tiles.
   * - ``dw_network``
     - One job that loads every operand, runs a 3x3 convolution, two depthwise layers (stride 1 and 2), a 1x1 convolution and a depthwise layer with max pooling, each reading the output of the one before, and stores the last output. It runs with ``MODE_FLOOR`` at PERF, DUAL and TRIPLE.
   * - ``dw_alert``
     - A depthwise layer of 44 channels from PERF and from DUAL with the alert raised after five tiles. The execution must hold tiles of its first mode and of TRIPLE. Then a 64-channel layer from PERF and from DUAL, at stride 1 and 2, takes the alert in a cycle in which the engine holds a fetched tile that does not stream yet. The first tile issued in TRIPLE must follow the alert within 132 cycles (a tile time of 32 plus 100), and at least one of the four runs must cancel tiles. Then the alert is aimed from a clean run at the last drain cycle of a stride-2 layer, and retried with a corrected aim until it lands, and the next layer must start in TRIPLE.
   * - ``dw_escalate``
     - Depthwise layers of 40 to 46 channels raised to TRIPLE by the alert at three points in mid-layer, from PERF and from DUAL, where the DUAL band is 16 channels wide and must continue as 8-channel TRIPLE sub-bands. Every TRIPLE tile must be at most 16 pixels by 8 channels, and the results must equal the model.
   * - ``dw_replay``
     - A DUAL depthwise layer with INT32 outputs. An accumulator flip in one lane fails a tile, and a second flip in the same lane, made once a tile of the next epoch appears, fails the replay. The test retries up to six times until a run counts at least two replays, and that run must count one escalation and at least two fault records, the first two in DUAL. No run may count an uncorrectable tile, and the results must equal the model.
   * - ``dw_fault_inject``
     - The four lane registers of the depthwise engine flipped as ``fault_inject`` flips PE registers, on a layer of 8x40 inputs and 32 channels, 6 per class and mode by default (``+injections=N``), with the same checks and the PERF vulnerability printed per class with its 95% Wilson score interval. TRIPLE flips go to lanes 0 to 23. ``+modes``, ``+perf_flips`` and ``+redundant_flips`` work as in ``fault_campaign``.
   * - ``dw_fault_campaign``
     - The flips of ``dw_fault_inject`` in campaign numbers (200 per class in PERF and 50 per class in DUAL and TRIPLE by default), on a layer of 2x32 inputs with 32, 16 or 8 channels in PERF, DUAL or TRIPLE, which fills every lane of the mode with one tile column. It runs in ``make fault_campaign`` only, not from ``dv/tests.list``.
   * - ``dw_stream_flip``
     - One bit of one of the 16 step control registers of the depthwise stream (two stages of eight copies) flipped in a random cycle in which the stream runs a tile, in a DUAL and a TRIPLE layer, 24 jobs per mode by default (``+injections=N``). A DUAL flip with an effect must be detected and replayed, a TRIPLE flip must be voted without a mismatch or replay, no flip may escalate or be uncorrectable, and memory must equal the model. A flip counts as having an effect where it moved the mismatch, replay or vote counters, so a flip of a field that the step does not use (the pad value away from the padding, for example) counts as one without an effect. The test turns off the depthwise assertions that the start lanes agree and that the pixels of a pair come one cycle apart, because an upset of one control copy breaks both on purpose.
   * - ``dw_ecc_double``
     - A double-bit error planted in the depthwise weights in every bank must abort a DUAL and a TRIPLE depthwise layer with ``POISON`` and a scratchpad address in the corrupted row. The layer then runs again after a reload.
   * - ``dw_padded_s2_narrow``
     - A padded 3x3 stride-2 depthwise layer of 21 output columns and 36 or 20 channels, raised to TRIPLE in mid-layer from PERF and DUAL, and run in TRIPLE throughout. The last tile must be a TRIPLE tile of fewer than 16 pixels and 8 channels.
   * - ``dw_perf``
     - A resident 3x3, stride-1, 64-channel depthwise layer with 56x56 outputs in PERF. It prints ``PERF_LAYER_CYCLES``, the testbench's count from the first descriptor read to ``o_irq`` and the share of peak depthwise MACs (32 x 9 per cycle) of each, and checks the outputs.
   * - ``dw_onnx``
     - The depthwise ONNX cases on the design: ``ConvInteger`` with one group per channel as raw INT32 exactly, ``QLinearConv`` with one group per channel within one LSB

Layer overlap and the alert at layer boundaries
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - Stimulus and checks
   * - ``mode_alert_boundary``
     - The alert where tile issue waits on something other than the feeder, each case printing its figure and bound. Two 1x1 layers with K = 32 run in one job, the second without ``WAIT``, and the alert rises one cycle after the second layer starts (the first layer's last tile issued), with INT8 and with INT32 output in the first layer. Behind the INT32 layer the second layer waits for the credits that the first still holds, so its bound is the first layer's steady issue interval, measured from its third to its sixth tile, plus 100 cycles. In a layer with INT32 output, paced by post-processing, the alert rises 0 to 3 cycles after the sixth tile, and the bound is the steady issue interval, measured from the third to the sixth tile, plus 100 cycles. A ``DWCONV`` layer of 44 channels has the alert after its fifth tile, with tiles queued. Chained ``CONV`` to ``DWCONV`` and ``DWCONV`` to ``CONV`` pairs have the alert at the boundary. With ``CTRL.LAYER_REPLAY`` set, the alert rises while a layer with 2x2 max pooling retires and the next has issued a tile, which must restart alone. Last, two runs aim the alert at the last drain cycle of the first of two 1x1 layers with K = 64, whose tiles drain in separate bursts. The test watches the array's drain lanes for the first result of the first layer's last tile, and takes the last result 3(N/2 - 1) cycles later, from the drain timing. One run raises ``i_rad_alert`` in that cycle. The other raises it 3 cycles earlier, so that the alert level behind the two synchronizer stages and its register rises in that cycle, which the mode state machine shows by entering QUIESCE in the next one. Each run checks its aim against the end of the burst of drain lanes that the tile then shows, reports whether it landed and fails if it did not. In every case the first TRIPLE tile must follow within one tile time plus 100 cycles, where a depthwise tile time is 33 cycles, and the results must equal the model. An array tile counts when the feeder takes it and a depthwise tile when it takes its issue credit. Where that depthwise tile reaches the drain checker later, that figure is printed as well.
   * - ``overlap_chain``
     - Pairs of layers in one job where the second reads the first's outputs without ``WAIT``: ``CONV`` to ``CONV``, ``CONV`` to ``DWCONV``, ``DWCONV`` to ``CONV``, ``DWCONV`` to ``DWCONV``, and INT4 outputs read as INT4 operands. Every output of both layers is stored and compared with the model, and every boundary without ``WAIT`` must start the second layer while the first is in flight. A last pair has a first layer of one pixel block (32 pixels, two bands), so that the second layer's first tile reads the first layer's last tile and must wait for it. The alert rises as the second layer starts, and its figure is printed and checked against the bound.
   * - ``overlap_fetch_walk``
     - Pairs of independent ``CONV`` layers in one job, the second without ``WAIT``, in which the activation fetch lanes still walk the first layer's last tile when the second layer's first tile is loaded into them. The first layer has a 7x7 kernel and one scratchpad word per pixel (3 channels, or 1), so that its last 32 operands span more words than a fetch lane buffers. It is followed by a 3x3 layer of 18 channels (three words per pixel) in PERF and in TRIPLE, and by a 1x1 layer (one kernel column) in PERF. Every output of both layers must equal the model, and each second layer must start while the first is in flight.
   * - ``overlap_random``
     - Random networks of three to five ``CONV`` and ``DWCONV`` layers in one job, 6 by default (``+networks=N``). Most layers read the output of the layer before, a fifth of them have ``WAIT``, and random layers use stride 2, pooling, clamps, INT4 outputs read as INT4 operands, INT32 outputs as the last layer, residual add from memory, and residual blocks in which a same-size layer adds the output that it reads. A quarter of the layers, and the residual blocks at random, have ``MIN_MODE`` DUAL or TRIPLE, so that neighbouring layers start in different tile modes. Every layer's output is stored and compared with the model, and every boundary without ``WAIT`` between layers of the same ``MIN_MODE`` must overlap (where the mode changes, the mode change sequence runs first, and the earlier layer may finish before the later one starts). Every other network is split after its first layer into two jobs pushed back to back, whose completion records must come in push order and whose layers must never be in flight together.
   * - ``overlap_network``
     - One network of seven small layers (``CONV``, ``DWCONV``, stride 2, INT32 last) run as a job of layers alone, once with ``WAIT`` on every layer and once without, with the operands loaded and the outputs stored by jobs of their own. It prints ``PERF_JOB_CYCLES`` of both runs and the cycles saved, checks the results, and requires the run without ``WAIT`` to take fewer cycles.
   * - ``overlap_faults``
     - Two independent DUAL layers, the first with 288-cycle tiles and the second without ``WAIT``. Half a tile after the second layer starts, an accumulator bit of PE (0, 0) is flipped, which hits a tile of the first (retiring) layer. With one flip the tile is replayed, with a second flip in its replay it escalates, and with all four PEs of quad (0, 0) flipped in the TRIPLE replay it is uncorrectable and the job ends with ``MISMATCH`` and the first layer's index. The fault records, their layer ids and modes, and ``CNT_REPLAY``, ``CNT_ESCALATE`` and ``CNT_UNCORR_TILE`` must equal the model's expectation, and both layers' outputs must equal the model where the job ends OK. A further run fails one tile of each layer, the second in the issuing layer's first tile taken after the replay, and the two fault records must come in the model's order, the retiring layer's first, with two replays and no escalation. Then the job is aborted while both layers are in flight by a double-bit error in the second layer's weights (``POISON``, index 1, an address in the corrupted row). The error is planted in the row that holds the first weights of the second layer's channel 1, which the feeder reads for the first operand of the second layer's first tile, the first layer has INT32 output so that post-processing keeps it in flight meanwhile, and the second layer's input is placed away from the first layer's output so that its padded read span does not hold its first tile back. A probe of the scratchpad's weight responses must see the first poisoned read with two layers in flight, and the test prints whether the aim landed. The job is also aborted by SLVERR on a ``STORE`` beside the layers (``BUS_ERROR``) and by a ``LOAD`` of zero bytes beside them (``DESC_ERROR``). Each abort must meet two layers in flight, and the next job must run normally. Last, a reset while both layers are in flight, an ``ID`` read in the first cycle after it, empty queues, and a job afterwards.
   * - ``overlap_conv_dw``, ``overlap_dw_conv``
     - A chained pair across the two engines, ``CONV`` then ``DWCONV`` or the reverse, run clean, then with the alert 0, 40 and 80 cycles after the second layer starts, and as three chained layers from PERF, DUAL and TRIPLE. The results must equal the model, and the alert figure, which counts a depthwise tile at its credit take as in ``mode_alert_boundary``, must meet one tile time of the second layer plus 100 cycles. ``overlap_dw_conv`` also flips an accumulator bit of depthwise lane 0 in a DUAL depthwise layer just after the convolution behind it starts, retried with later flips up to five times until a replay is counted, and the one fault record must name the depthwise layer.
   * - ``overlap_dw_span``
     - A 3x3 ``CONV`` layer (64 to 32 channels, 8x16 outputs, K = 576) followed without ``WAIT`` by an unchained padded ``DWCONV`` layer (32 channels, 8x16) whose input starts at the byte after the convolution's last output byte, with dense pitches (32 and 512). The pair runs clean, with both layers at ``MIN_MODE`` TRIPLE, and with the alert 1 and 41 cycles after the depthwise layer starts. In each run but the clean one, the depthwise layer's first TRIPLE tile must take its credit while bytes of the convolution's output are still unwritten, and with the alert the figure, counted at that credit take, must meet the depthwise tile time plus 100 cycles (133). The results must equal the model.
   * - ``overlap_dw_alert_stream``
     - A ``DWCONV`` layer (3x3, stride 1, 32 channels, 16x32 outputs, one tile per output row) followed without ``WAIT`` by a 1x1 ``CONV`` layer with 32 input channels (K = 32, bound 132) that reads its output, with the alert 0, 5, 10, 20 and 40 cycles after the depthwise layer's last tile starts to stream and no depthwise tile queued behind it. The stream start is taken in the same run from that tile's tag, which reaches the drain checker two cycles after the first stream step. The alert for offset 0 is aimed from the tag of the tile before it and the 33 stream steps of a row start, and every other offset from the last tile's own tag. Each run checks its offset against the last tile's tag, checks that no depthwise tile was cancelled, and prints the figure from the alert to the convolution's first TRIPLE tile, taken by the feeder, which must meet the bound. The convolution must issue every tile once in TRIPLE, and both layers' results must equal the model.
   * - ``overlap_paced``
     - A 1x1 layer with INT32 output, paced by post-processing, followed by an independent 3x3 layer without ``WAIT``. The pair runs clean, with the alert 0 to 2 cycles after the paced layer's sixth tile (bound: its steady issue interval plus 100 cycles) with the alert as the second layer starts, and with the alert just after the second layer's first tile has taken a credit, so that DRAIN feeds that 288-cycle tile while the paced layer holds the other credits (bound: the second layer's tile time plus 100 cycles in both). The second layer's input is placed just above the first layer's output, so its padded first tiles must not wait for the first layer's writes. The results must equal the model.
   * - ``overlap_layer_replay``
     - ``CTRL.LAYER_REPLAY`` set, a 3x3 layer with 2x2 max pooling (stride 1 and 2) retiring and a 1x1 layer issuing, and the mode raised by the alert or by ``MODE_FLOOR`` once the second layer has issued one to four tiles. Only the issuing layer may restart, from pixel 0 and channel 0 with every tile in the new mode, the retiring layer must be written once, and the results must equal the model. The alert figure is printed.
   * - ``overlap_dw_layer_replay``
     - ``CTRL.LAYER_REPLAY`` with depthwise layers, counting depthwise tiles at their credit take and at the drain checker through a probe of the engine. A ``DWCONV`` layer (8x32 outputs, 32 channels) is followed without ``WAIT`` by a 1x1 ``CONV`` layer with ``MIN_MODE`` TRIPLE, run with ``LAYER_REPLAY`` clear and set, and by one with ``MIN_MODE`` DUAL with it set. The depthwise layer must take its 8 PERF credits, have its last one or two tiles cancelled, and then issue exactly the tiles of the new mode that cover the cancelled tiles' outputs (ceil(P / 16) x ceil(C / 8) in TRIPLE and ceil(C / 16) in DUAL for each), with no restart. With the alert raised as the mode change for the waiting TRIPLE start enters QUIESCE, so that the alert level is up before DRAIN ends, the depthwise layer must restart once with all its 64 TRIPLE tiles from pixel 0 and channel 0. The alert after the fifth tag of a 10x40x44 ``DWCONV`` layer must restart it once with its 180 TRIPLE tiles, and ``MODE_FLOOR`` DUAL at the same point with its 60 DUAL tiles. The alert 2, 4 and 16 cycles after a ``CONV`` to ``DWCONV`` boundary must restart the depthwise layer once with its 50 TRIPLE tiles while the convolution finishes once in PERF. In every case at most two PERF tiles may be cancelled, the convolution must issue all its tiles once in the new mode and, where it runs second, after the depthwise layer's last tile, each output must be written once per execution, and the results must equal the model. The alert figures are printed and checked against 132 cycles.
   * - ``overlap_mode_rise``
     - A ``DWCONV`` layer followed without ``WAIT`` by a layer whose ``MIN_MODE`` is above the tile mode in use, so that the engine cancels the first layer's queued last tiles in the mode change that the start waits for: ``DWCONV`` to ``DWCONV`` at stride 1 and 2, reading the first layer's output or an input of its own, with ``MIN_MODE`` DUAL and TRIPLE, then ``DWCONV`` to ``CONV`` in TRIPLE, and a ``CONV``, a ``DWCONV`` with INT4 output and an independent stride-2 ``DWCONV`` in TRIPLE. Every job must complete, tiles must run in the raised mode, and the results must equal the model.
   * - ``rate_rewind_overlap``
     - The pair of ``overlap_faults`` (two independent DUAL layers, the first with 288-cycle tiles and the second without ``WAIT``). A tile of the retiring layer fails by an accumulator flip half a tile after the second layer starts, and the mode rises to TRIPLE either by the fault-rate level, whose threshold of one lets that mismatch raise it, or by ``MODE_FLOOR`` written 0, 12 and 40 cycles after the rewind, each with ``CTRL.LAYER_REPLAY`` clear and set. Each case must give one DUAL fault record of the retiring layer, one replay, no escalation or uncorrectable tile, the last tile in TRIPLE and both outputs equal to the model. With ``LAYER_REPLAY`` set it then runs the escalation, the uncorrectable tile and the failure in each layer of ``overlap_faults``.
   * - ``dw_rate_rewind``
     - The same rises on a rewind into a retiring DUAL ``DWCONV`` layer with the ``CONV`` layer of ``overlap_dw_conv`` behind it: an accumulator flip in depthwise lane 0 a few cycles after the convolution starts, retried up to six times with later flips until a depthwise tile is replayed, and the rise by the rate level or by ``MODE_FLOOR`` as the rewind is seen, with ``LAYER_REPLAY`` clear and set. The replayed run must give one DUAL record of the depthwise layer, one replay, no escalation or uncorrectable tile and the last tile in TRIPLE, and every run must leave memory equal to the model.
   * - ``switch_sweep``
     - A mode change swept in steps of 1 to 4 cycles (``+sweep_fine`` steps by one throughout) across the start of the second layer of a pair without ``WAIT``, from a clean run that measures it, in four parts chosen by ``+sweep_part`` (``top/switch_sweep``, ``top/switch_sweep_engines``, ``top/switch_sweep_jobs`` and ``top/switch_sweep_pulse``). Part 0 sweeps ``MODE_FLOOR`` TRIPLE over a ``CONV`` pair with ``LAYER_REPLAY`` clear and set, and, with a ``LOAD`` between the layers, the alert with ``LAYER_REPLAY`` and ``STOP`` for 300 cycles with the alert. Part 1 sweeps the alert over ``DWCONV`` to ``CONV`` with ``LAYER_REPLAY`` clear and set, and ``MODE_FLOOR`` over ``CONV`` to ``DWCONV`` with it set. Part 3 sweeps rises that fall again at once (``MODE_FLOOR`` TRIPLE then PERF, and a two-cycle alert pulse with ``ALERT_HOLDOFF`` 0). Part 2 sweeps ``MODE_FLOOR``, a self-test request and ``CTRL.FLUSH`` across the boundary of two one-layer jobs. Every run must give the model's records and memory and leave the mode state machine at rest in RUN, every swept pass must be clean, a second job met by the flush must either run with its record or be removed with both queues empty, and no pass and job may be active in the same cycle. The test prints where the events met the boundary.

Self-test, fault rate and scrub
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - Stimulus and checks
   * - ``selftest_smoke``
     - Self-test passes through the registers alone: one on an idle block with ``STATUS.SELFTEST_BUSY`` during it, a job after it, a job pushed while a pass runs and a pass requested while a job runs. Each pass must end without failure or time-out and with ``SELFTEST_SIG`` equal to the XOR of the reference model's sub-pass constants, the jobs must complete with the model's results, and no fault record, ``CNT_SELFTEST_FAIL`` or raised ``MODE_FLOOR`` may remain.
   * - ``selftest_clean``
     - One pass: ``SELFTEST_STATUS`` zero after reset, then ``DONE`` without ``FAIL`` and one pass counted, ``SELFTEST_SIG`` equal to the XOR of the six constants of ``chw_selftest_sig_pkg``, the pass at most 4,096 cycles (printed), ``STATUS.SELFTEST_BUSY`` during it, and no counter, fault record or error pulse from it. A job afterwards runs in PERF.
   * - ``selftest_jobs``
     - Three passes between jobs, two jobs pushed while a pass runs (10 and 1,500 cycles into it), which must start after the pass ends, and a start written while a job runs, which must wait for the job. No pass and job may be active in the same cycle, and every pass must be clean.
   * - ``selftest_reset``
     - A reset 5 cycles and twice a random number of cycles into a pass, ``ID`` read in the first cycle after the reset, ``SELFTEST_STATUS``, ``STATUS.SELFTEST_BUSY`` and ``MODE_FLOOR`` back at zero, then a clean pass and a job.
   * - ``selftest_stuck``
     - A stuck-at-1 on bit 9 of the accumulator of PE (2, 3), and a stuck-at-0 on bit 4 of drain lane (5, 0) into the checker, held through a pass and the next job. The pass must fail (``DONE`` and ``FAIL``), pulse ``o_err_uncorrectable``, count one ``CNT_SELFTEST_FAIL``, set ``IRQ_STATUS.FAULT``, queue one fault record of layer 0xFFFF and raise ``MODE_FLOOR`` to TRIPLE. The next job must run in TRIPLE and still match the model. With the fault removed and the floor cleared, a pass must be clean again.
   * - ``selftest_periodic``
     - ``SELFTEST_CTRL.PERIODIC`` with an interval of 3,000 cycles: idle passes must start 3,000 to 3,016 cycles after the previous pass ended, passes must run between jobs and never meet one, and clearing ``PERIODIC`` stops them.
   * - ``selftest_abandon``
     - Three passes, each with a job of a 3x3 layer with three input channels (K = 27) pushed 200, 1,200 and 2,200 cycles into it and the alert raised 0 to 2 cycles after the push. The pass must be abandoned (``SELFTEST_STATUS.ABANDONED`` without ``FAIL``, no pass counted, no counter or error pulse), the array handed back within 16 cycles after the alert's synchronizer, and the job's first TRIPLE tile must follow the alert within one tile time plus 100 cycles (132 cycles, printed). After the alert falls the pass must run again and be clean.
   * - ``selftest_interval_zero``
     - ``SELFTEST_INTERVAL`` 0 with ``SELFTEST_CTRL.PERIODIC`` set, written after reset ahead of a job of one ``LOAD``. The job must end OK within 6,000 cycles, and no pass may be counted in ``SELFTEST_STATUS`` or shown by ``STATUS.SELFTEST_BUSY`` over 12,288 cycles. A write of ``START`` must then run exactly one pass, with none over the next 8,192 cycles. With an interval of 1 a job must still end OK within 14,192 cycles, and every pass must be clean.
   * - ``selftest_periodic_low``, ``selftest_periodic_alert``
     - ``PERIODIC`` with ``SELFTEST_INTERVAL`` of 0, 1, 2, 3 and a quarter and three quarters of a job, each with three jobs queued at once and the alert low, then with 1, 3 and 200 and the jobs pushed into a running pass with the alert high, and with 2 while the alert rises and falls at random for 30,000 cycles with two jobs kept queued. A probe marks each stretch in which a job is queued and none runs: with the alert low it may last one pass (4,096 cycles plus 96) and hold one pass start at most, with interval 0 no pass may start, with the alert high it may last 48 cycles and hold no pass start, and while the alert changes it may last 4,208 cycles. With the alert low a pass must run between every two jobs where the interval is at most half a job. ``SELFTEST_STATUS`` must count the passes that ran their full length and show no failure, an abandoned pass must not start again while the alert stays high, and it must start within 68 cycles of the alert's fall.
   * - ``selftest_alert_periodic``
     - ``PERIODIC`` with an interval of 600 cycles and ``ALERT_HOLDOFF`` 64 under an alert that stays high apart from short falls. Six jobs arrive, three of them during a pass. Every job must run in TRIPLE and match the model, at least three passes must be abandoned by arriving jobs, no pass and job may be active in the same cycle, and after the alert a periodic pass must run to its end without ``ABANDONED``.
   * - ``selftest_push_start``
     - Under the alert, job A is pushed, a pass is requested behind it, and job B's address is written. B's push is then one write without random delays, begun a set number of cycles after A's last tile starts at PE (0, 0). Both scrub intervals are zero, so from there nothing in A waits on the bus or the scrub, and the pass takes the array a fixed number of cycles later. A first round with a late push measures both steps, and three rounds then aim B's queue cycle at the pass's first cycle and at one cycle to either side of it. B queued in the pass's first cycle or one cycle later must abandon the pass within 2 cycles, and B queued in the cycle before must keep the pass from starting, so that it runs after B. The test reports whether B landed in the pass's first cycle and fails if it did not. No pass and job may be active in the same cycle, and no pass may fail.
   * - ``selftest_clear_step``
     - A clean pass watched cycle by cycle: 97 tile starts at PE (0, 0) (96 tiles and the clear tile) and one pulse of the clear source, between the clear tile's start and tile 16's (the distances are printed). Then eight passes, each abandoned by the alert raised from 40 cycles before to 2 cycles after the cycle of that pulse, so that the abandon meets the clear tile in flight, the clear step itself and the wait after it. Each must hand the array back within 16 cycles after the alert's synchronizer, read as abandoned and move no counter, and the pass that runs again after the alert falls must be clean. Then the clear source is flipped off in the cycle of its pulse, so that the pass must fail and report as a failed pass (``FAIL``, one fault record of layer 0xFFFF, ``CNT_SELFTEST_FAIL``, ``MODE_FLOOR`` TRIPLE), and a pass after the floor is cleared must be clean. Last, pass-active is flipped off twice and then the grant twice, each for one cycle at a random cycle of a pass. Each upset must abandon the pass without a failure, and the pass must run again and be clean. No pass and job may be active in the same cycle, and ``a_no_job_tile_in_selftest`` stays on.
   * - ``selftest_ctl_flip``
     - Each of the three self-test control registers flipped once per job at a random cycle of the job's tiles, in two DUAL jobs, two TRIPLE jobs and one PERF job of a 3x3 layer with 10x10 outputs and 16 to 32 channels (``+ctl_flips=N`` sets the DUAL and TRIPLE jobs per register), each job followed by a self-test pass and each mode by a store of the outputs. In DUAL and TRIPLE there must be no wrong output byte, a completion record with status OK, no escalation and no uncorrectable tile, and the safety unit's monitor may see a pass meet the job in the flipped cycle of pass-active alone. In PERF the job must end, and the test prints the status and the number of stored output bytes that differ from the model. Every pass after a flip must be clean with the model's signatures. The test turns off ``a_no_job_tile_in_selftest`` of ``chw_top`` for two cycles from the falling edge of each flip of pass-active or of the grant, because a job tile meets the flipped register on purpose.
   * - ``fault_rate``
     - A DUAL layer with ``FAULT_THRESHOLD[15:8]`` at 2 and accumulator flips in two tiles at different positions. The second mismatch must raise the layer to TRIPLE in mid-layer without an escalation, with two replays and the model's results. After quiet windows the next layer must start in DUAL again, and with both thresholds at zero three mismatches must leave the mode alone.
   * - ``scrub_correct``
     - Single-bit flips planted in six rows through the RAM probe while a ``LOAD`` writes them, never read by a job. Two sweeps at an interval of 1 must count each once in ``CNT_ECC_CORR`` with one ``o_err_correctable`` pulse each, set ``IRQ_STATUS.ECC_CORR`` and leave ``ECC_ADDR`` on a planted row, and ``SCRUB_SWEEPS`` must equal the sweep pulses. A further sweep must find nothing, and a ``STORE`` of the rows must return the loaded data without a correction.
   * - ``scrub_double``
     - Two-bit flips in three weight rows of a layer. A sweep, with a job running beside it, must count them in ``CNT_ECC_UNCORR``, pulse ``o_err_uncorrectable`` and set ``ECC_ADDR`` bit 31 on a planted row without aborting the job. The layer reading the rows must then abort with ``POISON`` and an address in those rows, and it runs again after a reload.
   * - ``scrub_partial``
     - Eight rounds of single-bit flips in eight rows, each followed by six ``LOAD`` transfers of 1 to 7 bytes per run into the same words, while the scrub runs at an interval of 1. A ``STORE`` must then return the transfers' data.
   * - ``scrub_sweep``
     - Sweeps at an interval of 4 idle (at least 6,144 x 4 cycles) and under heavy traffic (up to 16 jobs of a layer with a concurrent ``LOAD``, until two sweeps have ended), which must end within 6,144 x max(I, 43) cycles, no sweep with ``SCRUB_INTERVAL`` at 0, sweeps at ``SCRUB_INTERVAL_ALERT`` while the alert is high, and none after it falls.

The expected self-test signatures come from ``dv/model/gen_selftest_sig.py``, a model of the pass written from the microarchitecture's "Array self-test" section alone. It steps the two pattern generators over every operand, the 32 operands of the clear tile included, forms the byte of every chain lane by the lane table and the data index of each copy, accumulates every PE as the array does, applies the drain checker's compare, vote, attempt count and fault record rules, and steps the twelve signature registers with every pixel and verdict. The clear tile gives no pixel and no verdict in a fault-free pass, and the model empties its checker at the clear step. It computes the pass for each of the four builds of ``ENABLE_TRIPLE`` and ``ENABLE_INT4``, and it fails where a build without TRIPLE would give sub-passes 0 to 2 other signatures than the build with TRIPLE and the same operand formats, so the package's two parameters serve all four builds. It writes ``rtl/safety/chw_selftest_sig_pkg.sv`` (``make selftest_sig``), and ``make lint`` fails where the committed package differs from its output. Where the section leaves a detail open, the model takes these readings: a fault record names the tile-local pixel as its row and the channel within the band as its column, in pixel order; every mismatch of a pass is a first failed attempt, so its fault word has ``o_rewind`` set and ``o_escalate`` and ``o_uncorrectable`` clear; a DUAL pixel carries the copies' common value; ``o_vote_corrected`` is zero on PERF and DUAL retires. In the model's fault-free pass every tile of sub-passes 2 and 5 mismatches, the last tile of each in row 0 and column 0 with 15 further mismatches, so those two signatures hold only fault words.

Spare-column repair
~~~~~~~~~~~~~~~~~~~

The repair tests hold permanent stuck-at faults and follow each self-test pass with the repair model of ``dv/model/chw_repair_model_pkg.sv``. The model is written from the interface specification's "Spare-column repair" and "Array self-test" sections and the register tables alone. It takes the map in use, the pending change and the faults, and gives for each pass the failing physical pairs of its regular part and of its trial part, the diagnosed pair, the repair decision (a new automatic change, commit, revert, the spare marked bad, or no change), and the values that ``REPAIR_STATUS``, ``REPAIR_FAIL_MAP``, ``FAULT_PASS``, ``REPAIR_LAST_FAIL``, ``CNT_REPAIR``, ``CNT_SELFTEST_FAIL``, ``IRQ_STATUS`` bits 2, 6 and 7, ``MODE_FLOOR`` and the error outputs must then show. For a job it gives the tile mode (the floor, or TRIPLE while a change is pending) and what the specification promises where a fault is still in use: exact outputs in DUAL through replay and in TRIPLE through the vote, and nothing in PERF. Where no fault is in use the outputs are those of the layer model, and the output monitor checks every byte and that each output is written once.

The model places faults by these rules. A fault in a PE fails the physical pair of its column where that pair computes under the map of the part. An activation fault also fails every pair in use to its right on the same chain, through the bypass of a skipped pair. A fault at the drain checker's input lane fails the physical pair that computes its logical pair. A skipped pair, and the spare while no map is in use, fail nothing. Where only the trial part fails, its lowest failing pair decides, as the specification gives it: above the trial pair the spare is marked bad, and below it the pass fails as if the trial part were regular. The model assumes that a pass detects every fault that the tests hold. The tests therefore put their faults in PEs that compute in every mode, on bits of values that change often, and a fault that a pass misses shows as a failed check of the first pass.

The PE stuck-at probe deposits a held bit after every rising clock edge into one or two PEs, named by row and physical column 0 to N + 1 from the path ``u_array.g_row[i].g_col[j].u_pe``. It holds the activation hop, the weight hop, the product, the accumulator or the drain register (``drain_data_r``, the PE's shadow and drain stage). The shadow case holds the drain register of row N - 2, which carries that PE's own result only, and the drain case holds the one of row 0, which carries every result of the even rows of its column. A held fault stops the top-level tile checkers until the next reset, as a flip does. Before the first pass each test checks ``CAPS`` bit 11 and that the probes see N x (N + 2) PEs.

The tests of upsets, resets, alerts and job streams commit a map through ``REPAIR_CTRL`` (a software map write followed by its confirm pass), then meet the map and its pending changes with jobs, alerts, resets and upsets. Job results come from the layer model, because the map is invisible to jobs. The tests find the map copies, the load-path registers and the apply register through the keep-register probe by the instance names ``u_map_copy``, ``u_map_load`` and ``u_map_apply``, and the grant as ``u_cmd.u_st_grant``. A copy of a map that skips a pair holds a nonzero value and a copy of no map holds zero, so the probe tells whether the copies hold a skip. Every confirm pass must be clean with the model's signatures and last at most 4,096 cycles. The expected signatures are those of N = 32, so the tests run on the default build only.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - Stimulus and checks
   * - ``repair_pe``
     - For each register class named by ``+sites`` (activation, weight, product, accumulator, shadow and drain) and each pair named by ``+pairs`` (0, N/4 and N/2 - 1), from reset with ``REPAIR_CTRL.AUTO`` set: a held fault and one pass request. The pass must fail with one ``o_err_uncorrectable`` pulse, one fault record of layer 0xFFFF whose ``FAULT_PASS`` names the pair, ``REPAIR_FAIL_MAP`` as the model gives it and a pending automatic change. The confirm pass must follow at once and commit the map, with one ``o_err_correctable`` pulse, ``CNT_REPAIR`` 1, ``IRQ_STATUS.REPAIR_DONE`` and ``MODE_FLOOR`` back at 0. PERF, DUAL, TRIPLE, INT4 and depthwise jobs of 32 channels over 64 pixels then run with the fault still held, in their own modes and with the model's outputs. ``top/repair_pe_act`` to ``top/repair_pe_drain`` run one class each, ``top/repair_pe_short`` the activation class in pair N/4, and ``top/repair_pe_n8`` and ``top/repair_pe_n4`` the reduced arrays.
   * - ``repair_spare``
     - An accumulator fault in the spare pair with ``AUTO`` set. The first pass must run its trial part under trial pair 0, fail there alone and count as a passing pass: ``REPAIR_STATUS.SPARE_BAD``, ``REPAIR_FAIL_MAP`` bit 31, ``IRQ_STATUS.REPAIR_FAIL``, one ``o_err_correctable`` pulse, no uncorrectable pulse, no fault record and ``MODE_FLOOR`` unchanged. The second pass must run no trial part and pass, and PERF and DUAL jobs must run in their own modes. After ``REPAIR_CTRL.CLEAR`` the next pass must run a trial part under trial pair 1 and mark the spare again.
   * - ``repair_spare_pair``
     - The spare fault together with a weight fault in pair N/4. The pass must fail and make an automatic change, and the confirm pass must fail on the spare, restore no map, set ``FAILED`` and ``IRQ_STATUS.REPAIR_FAIL`` and keep the TRIPLE floor, with an uncorrectable pulse and a fault record for each failed pass. A later failed pass must make no change, and a job must then run in TRIPLE with the model's outputs.
   * - ``repair_two_pairs``
     - A product fault in pair 0 and an accumulator fault in pair N/2 - 1. The candidate must skip pair 0, and the confirm pass must fail on pair N/2 - 1 and revert the map.
   * - ``repair_voter``
     - A stuck bit on the drain checker's input lane of logical pair N/4. The confirm pass must fail on the physical pair that then computes that logical pair and revert the map. A further pass must make no change while ``FAILED`` is set, and after ``CLEAR`` a failed pass must try the repair again. With the fault removed, ``CLEAR`` and ``MODE_FLOOR`` written 0, a pass must be clean and a PERF job must run in PERF.
   * - ``repair_perf_job``
     - A PERF job, then the same layer again with an accumulator fault in pair N/4 held from one tile time into it. The job's outputs are not checked. The pass after it must fail with the uncorrectable pulse before the corrected pulse of the commit, and its ``FAULT_PASS`` must name the second job as the last completed one. The jobs of ``repair_pe`` then follow.
   * - ``repair_trial_rotate``
     - An activation fault in pair 3 (pair N/2 - 1 at N = 4) with ``AUTO`` clear, over up to six passes with ``MODE_FLOOR`` written 0 before each. Every pass must fail with pair 3 diagnosed, its trial part under trial pair 0, 1, 2 and onwards, and the spare never marked bad, including the pass whose trial map skips pair 3 and passes. With ``AUTO`` then set, the next failed pass must lead to a committed repair, and the jobs of ``repair_pe`` follow. ``top/repair_trial_rotate_n8`` runs it at N = 8.

After each pass the tests read ``REPAIR_FAIL_MAP``, ``SELFTEST_STATUS`` and ``REPAIR_STATUS`` while any confirm pass runs, so ``REPAIR_STATUS.CONFIRMING`` is compared only once the passes have ended. ``PAIR`` is compared only while a map is committed, the pending fields only while a change is pending, and ``LAST_JOB`` of ``FAULT_PASS`` and ``REPAIR_LAST_FAIL`` only where ``LAST_JOB_VALID`` is set, because the specification gives them no value otherwise.

Each test counts the cover points below for a pass whose register checks all passed, prints the counts, and fails where a point that it aims at was not hit.

.. list-table::
   :header-rows: 1
   :widths: 35 45 20

   * - Cover point
     - Pass outcome
     - Aimed at by
   * - ``c_repair_pass_fail``
     - A regular pass fails
     - ``repair_pe``
   * - ``c_repair_auto_change``
     - A failed pass makes an automatic change
     - ``repair_pe``, ``repair_two_pairs``, ``repair_voter``
   * - ``c_repair_commit``
     - A confirm pass commits its map
     - ``repair_pe``, ``repair_perf_job``, ``repair_trial_rotate``
   * - ``c_repair_confirm_fail``
     - A confirm pass fails and the map is reverted
     - ``repair_spare_pair``, ``repair_two_pairs``, ``repair_voter``
   * - ``c_repair_no_change``
     - A failed pass makes no change
     - ``repair_spare_pair``, ``repair_voter``
   * - ``c_repair_spare_bad``
     - The trial part alone fails
     - ``repair_spare``
   * - ``c_repair_no_trial``
     - A regular pass runs without a trial part
     - ``repair_spare``
   * - ``c_repair_trial_skips_fault``
     - A failed pass whose trial part passes
     - ``repair_trial_rotate``
   * - ``c_repair_trial_fail_with_regular``
     - A failed pass whose trial part fails too
     - ``repair_spare_pair``, ``repair_trial_rotate``
   * - ``c_repair_last_job``
     - A failed pass with ``FAULT_PASS.LAST_JOB_VALID`` set
     - ``repair_perf_job``

The specification defines the self-test's patterns and signatures for N = 32 only, so the forms at N = 4 and N = 8 pass only where the design's expected values hold at those sizes.
   * - ``repair_write_job``
     - A map written one to two tiles into a job of 288-cycle tiles, four times: a first map, a map over it, no map, and a map that skips the spare, which asks for no map. The write must be answered OKAY and show as a pending software change with the map in use unchanged. The job must end with the model's values, every tile it takes from one tile time plus 100 cycles after the write must be TRIPLE, and the map copies must not change before the confirm pass takes the array, which must happen after the layer's last write. The confirm pass must commit the map (``REPAIR_STATUS``, ``CNT_REPAIR``, ``IRQ_STATUS.REPAIR_DONE``, one ``o_err_correctable`` pulse), and the next job must run in PERF. Then, twice, a reset followed by a map write and three queued jobs, in either order. The confirm pass must run before the first layer starts and meet no job, and the jobs must run in PERF under the committed map with the model's values.
   * - ``repair_alert_confirm``
     - Five confirm passes, from no map to a map, from a map to another, from a map to no map and late in a pass, each with a job of K = 27 pushed 200 to 3,500 cycles into the pass and the alert raised 0 to 2 cycles later, and one with the alert alone. The pass must hand the array back within 16 cycles after the alert's synchronizer and read as abandoned without a counter or error pulse, the map in use before it must be back in ``REPAIR_STATUS`` and in the copies, and the change must still be pending. No pass may run while the alert stays high for a further 1,500 cycles with no job queued. The job must start in TRIPLE, and its first TRIPLE tile must follow the alert within one tile time plus 100 cycles (132 cycles, the worst printed). After the alert falls, the confirm pass must run again, pass and commit the change.
   * - ``repair_stream``
     - ``REPAIR_CTRL.AUTO`` set and 16 jobs (``+stream_jobs=N``) of a 3x3 layer pushed so that three are always outstanding, with a pass requested behind the third. When the pass takes the array, an accumulator bit of a random PE of physical pair N/4 - 1 is held stuck through the chw_tb_pe_stuck probe until the end. The pass must fail once (one ``o_err_uncorrectable`` pulse, one fault record of layer 0xFFFF, ``FAULT_PASS`` naming the pair and the id of the last job completed before the pass, and ``REPAIR_LAST_FAIL`` equal to it), at most one job may start between the failed pass and the confirm pass, the queue must hold jobs when the confirm pass starts, and at least three jobs must follow the repair. The map must then be committed as automatic, ``REPAIR_FAIL_MAP`` read zero, ``MODE_FLOOR`` be back at zero and the last job run in PERF. Every job must give the model's values with the fault still present. ``top/repair_stream_short`` runs 8 jobs.
   * - ``repair_reset_confirm``
     - A reset of 1 to 12 cycles 5 cycles and twice a random number of cycles into a confirm pass, the second time with a map already in use. In the first cycle after the reset a read of ``REPAIR_STATUS`` and the first write of a job push begin together. Both must be answered, the push with OKAY. ``REPAIR_STATUS``, ``REPAIR_FAIL_MAP``, ``CNT_REPAIR``, ``SELFTEST_STATUS`` and ``MODE_FLOOR`` must read zero and the copies hold no skip. The pushed job must run in PERF with the model's values once the scratchpad sweep has ended, and no pass may start.
   * - ``repair_map_flip``
     - With a map in use, one bit of each map copy, each load-path register, the apply register and the grant flipped once per job at a random cycle of its tiles, in PERF, DUAL and TRIPLE jobs, each time without a change and with a change written eight cycles into the job (then the flip lands after its first TRIPLE tile). Every DUAL and TRIPLE job must end OK with no wrong byte, and no flip may count an escalation, an uncorrectable tile or more than one ``CNT_MAP_CORR``. A PERF job is judged by its status and its stored outputs, since a judged PERF tile can still have results in the array when a copy is corrected. It must either end OK with outputs equal to the model, or end with ``MAP_ERROR`` with one ``o_err_uncorrectable`` pulse, ``IRQ_STATUS.REPAIR_FAIL`` and ``REPAIR_STATUS.MAP_ERROR`` cleared again by the restore step. In a job that ends OK, a flipped copy must count one ``CNT_MAP_CORR``, a counted correction must replay the tiles in flight with a fault record, a flip that counts none must cause no replay or mismatch, ``o_err_correctable`` must pulse once per correction and ``o_err_uncorrectable`` never. The map in use must stay and show no ``MAP_ERROR``, and a pending change must be confirmed by a clean pass after the job. The test turns off ``a_no_job_tile_in_selftest`` around each flip of the grant, as ``selftest_ctl_flip`` does. ``top/repair_map_flip_short`` flips the first register of each kind in a DUAL job without a change and in a TRIPLE job with one.
   * - ``fault_campaign_map``
     - The fault campaign of ``fault_campaign`` with a map in use that skips a physical pair drawn from the seed (``+map_pair=N`` sets it). Each flip draws a logical column and lands on the physical PE that computes it, so the spare pair takes flips and the skipped pair none. The judgement per mode is that of ``fault_campaign``, and at the end the map must still be in use with no map correction counted. ``top/fault_campaign_map_short`` runs two flips per class and mode.
   * - ``perf_target_map``
     - ``perf_target`` (placements 0 to 2) after a map that skips a physical pair drawn from the seed has been committed. The same limit of 33,205 cycles (85% of peak) applies, and the test prints each figure beside the release's 97.5% without a map.

Scratchpad banks, post-processing and measured figures
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests aim the clients of the scratchpad at chosen banks through the bank hash of "Scratchpad lanes" in ``doc/microarchitecture.rst`` (bank = addr[3:0] ^ addr[7:4] ^ addr[11:8] ^ addr[15:12] of the word address). A pixel pitch of 0x110 words steps nibbles 1 and 2 of the word address alike, so the pixels of a row stay in one bank. With a row pitch of 0x440 words a block holds 4x4 one-word pixels in any bank, and with a row pitch of 0x1001 words a block holds 8x8 pixels in bank 0 or 8. The blocks lie below byte 0x40000 and from 0x80000 on, and weights, parameter tables and other dense data lie between. Each test checks that the pixel words of its blocks hash to the bank it aims at. Output words are filled with random bytes before a layer writes them, and the stores cover whole words, so that a partial write that loses or moves a byte of its word fails the memory comparison. A ``LOAD`` beside a layer writes three bytes into each word of a block of the same bank without ``WAIT``, so that its partial writes meet the layer's accesses. A probe on the lane ports of the scratchpad follows every read of every client, and each test of this section fails where a read is answered in fewer than the 7 cycles of ``SPAD_RD_LATENCY``, where a response comes without a read, or where the range event of an access beyond the last row has not come by the first cycle in which its client group's flag of ``o_check_pending`` is low (see "Scratchpad lanes" in ``doc/microarchitecture.rst``).

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - Stimulus and checks
   * - ``spad_one_bank``
     - In PERF, DUAL and TRIPLE, one job on the 8x8 blocks of bank 0 or bank 8: a 1x1 layer from five input bytes per pixel (loaded as partial writes) to five output bytes, with its five weight vectors in the bank, a 3x3 layer without ``WAIT`` that reads all eight bytes of those output words and writes seven, and a 1x1 layer with a residual in the bank and INT4 outputs, while two partial ``LOAD`` transfers and a ``STORE`` of the input blocks run beside them. In the default build three depthwise layers of 8 channels run on the blocks of one bank beside a partial ``LOAD`` and a ``STORE``. Memory must equal the model.
   * - ``spad_every_bank``
     - For each of the 16 banks in turn, one small layer with its input, residual, output and, for a 1x1 kernel, weights in 4x4 blocks of that bank, beside two partial ``LOAD`` transfers into the bank and a ``STORE`` of the input: 1x1 and 3x3 kernels, pooling, residual add, INT4 and INT32 (one channel, half a word) outputs and depthwise layers, with the mode rotating through PERF, DUAL and TRIPLE. Memory must equal the model.
   * - ``spad_rmw_halves``
     - A layer whose output bands write parts of one word, each followed without ``WAIT`` by a layer that reads every byte of those words, so that reads of one word follow the partial writes of other tiles and lanes: INT4 outputs in TRIPLE bands of 8 channels (half words, one tile per band), INT4 outputs in DUAL with a last band of 4 channels, INT8 outputs of 5 and 13 channels into filled words, a pooled residual layer with INT4 outputs, and, in the default build, a TRIPLE depthwise layer with INT4 outputs read by a depthwise layer. Every output is stored and compared with the model.
   * - ``spad_scrub_contention``
     - The scrub at ``SCRUB_INTERVAL`` and ``SCRUB_INTERVAL_ALERT`` of 1 while six jobs of ``spad_one_bank`` layers (two per mode, in banks 0 and 8, from byte 0x80000 on) keep banks 0 and 8 busy with reads and partial writes. The RAM probe logs every read of the scratchpad rows below 2,048, which no client touches, so that each is a scrub read. A read of bank 0 names a step, and each other bank's read of the same row within 200 cycles of it joins it. Over every step that all 16 banks logged, the reads of one step must lie within 20 cycles (the longest scrub wait of 19 cycles of "Scrub" in ``doc/interface.rst``, and one cycle by which the request of the bank granted last in the step before can follow the step start), and the last reads of two consecutive steps must lie at most 43 cycles apart, the longest step of the same section. At least 512 steps must be timed and at least one must have a bank read 16 or more cycles after the first, so that the scrub's wait bound was reached. The test prints both figures and memory must equal the model.
   * - ``spad_range_contention``
     - A 1x1 layer (K = 64) whose last output word is 0xC0000, in bank 8, with its input in an 8x8 block of bank 8 and three partial ``LOAD`` transfers into bank 8 beside it, and a ``LOAD`` with ``WAIT`` behind them, in PERF, DUAL and TRIPLE, and a TRIPLE depthwise layer in the default build. The job must end with ``RANGE_ERROR``, the layer's index and the failing address 0xC0000, and the waiting ``LOAD`` must issue no read burst. The same layer with its output 2 KiB lower must then end OK beside a partial ``LOAD`` of the bank, with the model's results.
   * - ``post_residual_banks``
     - For each of the 16 banks a job of two residual layers: a 4x4 layer whose residual pixels all lie in a block of that bank, with its input and output in two other banks, 1 to 8 channels, INT8 or INT4 outputs and ReLU6 bounds on some, and a 40-channel layer whose residual starts at a word of that bank, some with pooling. Modes rotate through PERF, DUAL and TRIPLE, and the outputs are stored as whole words and compared with the model.
   * - ``post_pool_wide``
     - Max and average pooling, 2x2 and 3x3, stride 1 and 2, of 1x1 layers with 256 output columns, the width of the line buffer, with INT8 and INT4 outputs, and widths 253 and 249 (W mod 4 = 1, where a row's last write waits in one RAM), 255 and 254. Each layer runs in a job of its own with its output words filled first, and memory must equal the model.
   * - ``post_pool_wide_modes``
     - Pooling at 256 and 253 columns in DUAL and TRIPLE with 12, 20, 36 and 40 channels, so that bands and sub-bands cover part of a line-buffer quarter and the other lanes are written back as read, and, in the default build, pooled depthwise layers of 256 columns in DUAL and TRIPLE.
   * - ``post_int32``
     - INT32 outputs of 1 and 2 channels (half a word and one word) in one bank beside a partial ``LOAD``, of 3, 5, 17, 33 and 40 channels in the modes that alternate with the count, at stride 1 and 2, and, in the default build, depthwise layers of 20 and 9 channels in TRIPLE and DUAL, each into filled words stored whole.
   * - ``post_back_to_back``
     - In each mode one job of four pooled layers without ``WAIT``, which share the line buffer across both layer contexts: 256 columns with 3x3 max pooling, an independent 100-column layer with 2x2 average pooling at stride 2 in the next mode, a 1x1 layer with 2x2 max pooling on the first layer's output, and a 3x3 layer with 3x3 average pooling on the second's. Every output must equal the model.
   * - ``post_pool_abort``
     - Pooled layers of 256 columns and 8 rows aborted after their first pooled rows: by a double-bit error planted in input row 5 in every bank, which must end with ``POISON``, the layer's index and an address in that row, and by input rows 5 to 7 beyond 0xBFFFF, which must end with ``RANGE_ERROR``, in PERF, DUAL and TRIPLE, by the poisoned row in the second of two overlapped pooled layers, with the second layer's index, and, in the default build, in a TRIPLE depthwise layer. Each abort is followed by ``CTRL.RESUME`` and a fresh layer of the same shape at new places, whose outputs must equal the model.
   * - ``perf_scrub_interval``
     - Idle sweeps at ``SCRUB_INTERVAL`` 4 and 7 and at ``SCRUB_INTERVAL_ALERT`` 5 with the alert high. With an interval of at least 4 the banks keep up, so the sweep between two pulses of the scratchpad's ``o_scrub_sweep`` must take exactly 6,144 intervals. ``SCRUB_SWEEPS`` must equal the pulses.
   * - ``perf_dma_beats``
     - An aligned 64 KiB ``LOAD`` and ``STORE`` with the fast memory profile and the scrub stopped. The R beats of the transfer's bursts (the descriptor read left out) and the W beats must each number 2,048 and come in 2,048 consecutive cycles, one beat per cycle. The store's first reads, which meet no other access in their banks and no handshake in the 64 cycles before, must be answered in exactly 7 cycles. Memory must equal the model.
   * - ``perf_init_sweep``
     - Two resets of 8 and 3 cycles, each with ``STATUS`` read back to back and a job pushed during the init sweep. ``INIT_DONE`` must rise 6,144 cycles after the first cycle out of reset, within two cycles either side for the register read, and the job's first descriptor read must come after the last read that found the sweep running. The job must end OK with the model's results.

Soak
~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - Stimulus and checks
   * - ``soak``
     - A random mix of every feature at once, in 12 rounds of queued jobs (``+rounds=N``), run as ``top/soak``, ``top/soak_s2``, ``top/soak_s3``, ``top/soak_s11`` and ``top/soak_s14`` with seeds 1, 2, 3, 11 and 14, and as ``top/soak_irq_s2`` with seed 2 and ``+soak_irq``. Each job holds one to three ``CONV`` and ``DWCONV`` layers with their loads and stores, built like those of ``overlap_random``: chained or independent, INT8 and INT4 operands, INT8, INT4 and INT32 outputs, pooling, clamps, residual add from memory or from the layer before, and ``WAIT`` on a quarter of the boundaries. Each round draws its own ``ALERT_MODE``, ``ALERT_HOLDOFF`` (0 to 2,000), ``FAULT_WINDOW`` and ``FAULT_THRESHOLD`` (zero included), scrub intervals (50 to 400, and 16 to 64 under the alert) and ``CTRL.LAYER_REPLAY``, and pushes two to five jobs with random gaps of up to 3,000 cycles. Throughout the run, background threads pulse ``i_rad_alert`` (20 to 2,500 cycles high), pulse ``CTRL.STOP`` (50 to 1,500 cycles), write ``MODE_FLOOR`` and request self-test passes, so that passes meet queued jobs with the alert level high and low. Before about half of the jobs, single-bit upsets are armed in scratchpad rows that never had one, so that reads and the scrub correct them while layers run and replay. The rounds take turns: no flips, DUAL flips and TRIPLE flips. In a flip round every layer has that ``MIN_MODE``, and one bit of a random PE register or depthwise lane register is flipped in each job, at a random cycle while one of its layers has tiles in flight. A job that ends before the flip gets none. One round in six starts with ``CTRL.ENABLE`` clear, fills the queue with eight jobs, checks that a ninth push gets SLVERR, counts in ``CNT_QUEUE_REFUSED`` and sets ``IRQ_STATUS.QUEUE_REFUSED``, changes ``MODE_FLOOR`` and then enables the queue. Another round in six holds a job of two overlapped layers whose second layer's weight row is poisoned in every bank, which must end with ``POISON``, that layer's descriptor index and an address in the row, halt the block until ``CTRL.RESUME`` and let the jobs behind it run. A third round in six pushes four to six jobs with short gaps and writes ``CTRL.FLUSH`` after its first completion record. The jobs that ran must give their records in push order, and the rest are removed without records. Every completion record must match the model's prediction, and after every round memory must equal the model for every job that completed OK. A DUAL round must count as many replays as fault records, at most one per flip, each record in DUAL. A TRIPLE round and a round without flips must count no mismatch, replay or fault record. No round may count an escalation or an uncorrectable tile. At the end a last pass must be clean, with ``SELFTEST_SIG`` equal to the model's constants, no pass may have failed or met a running job, ``MODE_FLOOR`` must hold the last value written, no fault record may have been dropped, ``CNT_ECC_CORR`` must have counted the upsets that landed and ``CNT_ECC_UNCORR`` the poison, and both invariant monitors and the mode monitor must have found nothing.

Reduced build and small arrays
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - Stimulus and checks
   * - ``min_random``
     - On the reduced build, random INT8 layers with INT8 and INT32 outputs, 12 by default, with ``MIN_MODE`` of PERF, DUAL and TRIPLE in turn. No tile may run in TRIPLE, and DUAL must have been used.
   * - ``min_modes``
     - On the reduced build, ``CAPS`` bits 10 to 0 and the queue depth, ``ALERT_MODE`` reset to DUAL, and every value written to ``MODE_FLOOR`` and ``ALERT_MODE`` read back with 2 and 3 stored as 1. Layers with ``MODE_FLOOR`` 2, with ``MIN_MODE`` 2 and with the alert raised in mid-layer must show ``STATUS.EFF_MODE`` DUAL and run no TRIPLE tile.
   * - ``min_refused``
     - On the reduced build, ``CONV`` layers with ``INT4`` set and ``DWCONV`` layers at stride 1 and 2 must end with ``DESC_ERROR``, their index and descriptor address, then a plain layer runs
   * - ``min_xfer_int4``
     - On the reduced build, jobs whose ``LOAD`` and ``STORE`` descriptors have the ``INT4`` bit set, which a transfer ignores, must run normally
   * - ``min_int4_out``
     - On the reduced build, INT8 layers with the INT4 output format, with odd and even channel counts, in PERF and DUAL

The tests ``smoke``, ``err_load``, ``reset_mid``, ``stop_fetch_idle``, ``range_load_tail``, ``range_xfer_index``, ``range_conv_tail``, ``selftest_interval_zero``, every ``range_tail_`` test other than ``range_tail_dw``, the tests of ``STOP`` and periodic self-test above other than ``stop_sweep_dw`` and ``stop_sweep_dw_b``, ``spad_one_bank``, ``spad_rmw_halves``, ``post_pool_abort`` and ``perf_dma_beats`` also run on the reduced build, as the entries of the same names under ``min/`` in ``dv/tests.list``.

The tests ``smoke``, ``int4_odd``, ``modes`` and ``padded_s2_narrow`` also run on arrays of N = 4 and N = 8, and ``residual``, ``pool`` and ``raw_int32`` on N = 4, as the entries ending in ``_n4`` and ``_n8`` in ``dv/tests.list``. Their file lists, ``dv/gls/tb_n4.f`` and ``dv/gls/tb_n8.f``, build the testbench of ``dv/tb/tb.f`` with ``ENABLE_DEPTHWISE`` = 0 and the testbench's ``N`` parameter set to the size. At these sizes a tile holds fewer channels than a scratchpad word (N = 4 in every mode, and N = 8 in DUAL and TRIPLE and with INT4 outputs), so the tests check that post-processing writes each tile's channels into their own bytes of the word.

Unit tests
----------

Each unit testbench checks its unit against a model of its own and ends with one line ``N passed, M failed``. An entry ending in ``_init`` runs from the simulator's two-state random start of the unit's module, and an entry ending in ``_macros`` builds the RAM wrappers on the SRAM macro models (``+define+CHW_ASAP7_MACROS``).

.. list-table::
   :header-rows: 1
   :widths: 20 25 55

   * - Testbench
     - Entries of ``dv/tests.list``
     - What it checks
   * - ``dv/unit/ctrl``
     - ``unit/ctrl``, ``unit/ctrl_init``, ``unit/ctrl_min`` (reduced build)
     - ``chw_ctrl`` against a model of the register table: reset values and access types, unmapped addresses, every order of the AW and W channels, the job and completion queues with pushes and pops meeting full and empty queues, fault records, events meeting W1C and counter clears, ECC counts, interrupts, ``RESUME`` and ``FLUSH``, the mode state field, the alert synchronizer, the safety unit's registers and a failed pass, the performance counters, a reset with requests held through it, counter saturation (simulator only) and random accesses
   * - ``dv/unit/cmd``
     - ``unit/cmd``, ``unit/cmd_init``, ``unit/cmd_min`` (without TRIPLE and INT4)
     - ``chw_cmd`` with a model of the compute side: descriptor chains of every opcode, transfers beside layers and the ``WAIT`` flag, every validation rule and every abort cause, an uncorrectable tile included, halt, resume, flush and stop, the effective and tile modes with live rises, the alert hold-off and the fall at a layer start, and the mode state machine, layer overlap and descriptor read-ahead under "Mode state machine in the unit tests" below
   * - ``dv/unit/dma``
     - ``unit/dma``, ``unit/dma_init``
     - ``chw_dma`` against a model of each transfer and an AXI memory with random latency and backpressure: directed transfers, one beat per cycle on a long load and store without backpressure, every alignment, random transfers with and without error responses and descriptor fetches, the limits of 32 outstanding reads and 8 outstanding writes reached, queue stalls, a write address after its data, descriptor fetch errors, poisoned words of a store, ``STOP``, ``STOP`` followed by a reset, a reset in mid-burst and a descriptor fetch in the first cycle after reset
   * - ``dv/unit/tileseq``
     - ``unit/tileseq``, ``unit/tileseq_init``
     - ``chw_tileseq`` against a model of the tiling: directed and random layers, the target layer with the feeder taking a tile every 576 cycles and every 32 cycles, mode rises in mid-layer, read and write spans that cover every byte a tile touches, and the cases under "Mode state machine in the unit tests" below
   * - ``dv/unit/feed``
     - ``unit/feed``, ``unit/feed_n8`` (N = 8), ``unit/feed_init``
     - ``chw_feed`` with a scratchpad model: layers in every mode with every fed operand checked, one parity flip per tile in turn, a poisoned response with an abort in mid-layer and a recovery layer, a restart without waiting for idle, a flush in mid-tile, a reset in mid-layer, the bubbles of the target layer over pixel pitches of 8 to 256 words, and the cases under "Mode state machine in the unit tests" below
   * - ``dv/unit/array``
     - ``unit/array`` (N = 8), ``unit/array_n4``, ``unit/array_n32``, ``unit/array_init``
     - ``chw_array`` fed through the skew of every lane: back-to-back tiles of five reduction lengths in every mode and both operand formats, with every output compared with the sum of products that the testbench computes and the copies of every output drained together on disjoint chains, 24 random tiles with bubbles and partial rows, and a reset in the middle of a tile. Random tiles run with the self-test preload level high and low, and high with pass-active or the grant low, which must preload nothing. A clear with only one of the two set must clear nothing, and a clear in the middle of tiles must leave nothing to drain but the new tiles behind it. ``chw_pe`` asserts that a tile's first sum is its first product while ``i_test`` is low (``a_preload_only_in_test``) and that a clear leaves the PE empty (``a_clear_empties``).
   * - ``dv/unit/drain``
     - ``unit/drain`` (N = 8), ``unit/drain_n4``, ``unit/drain_n32``, ``unit/drain_init``, ``unit/drain_macros``, ``unit/drain_floor``, ``unit/drain_floor_n4``, ``unit/drain_floor_n32``, ``unit/drain_array``, ``unit/drain_array_n32``, ``unit/drain_array_n32_s5``, ``unit/drain_array_map``, ``unit/drain_array_map_n32``
     - The drain checker, alone and behind the PE array, under "Drain checker, post-processing and scratchpad" below
   * - ``dv/unit/spad``
     - ``unit/spad``, ``unit/spad_init``, ``unit/spad_macros``, ``unit/spad_pwr``
     - The scratchpad, under "Drain checker, post-processing and scratchpad" below
   * - ``dv/unit/ram``
     - ``unit/ram``, ``unit/ram_macros``, ``unit/ram_collide``
     - ``chw_ram_bank`` against a model of its words, under "One-port RAM bank" below
   * - ``dv/unit/post``
     - ``unit/post``, ``unit/post_s4`` (seed 4), ``unit/post_init``, ``unit/post_macros``
     - Post-processing, under "Drain checker, post-processing and scratchpad" below
   * - ``dv/unit/dw``
     - ``unit/dw``, ``unit/dw_s3`` (20 random layers), ``unit/dw_init``, ``unit/dw_macros``
     - ``chw_dw`` with a scratchpad lane model of random ready and a model of layer control with one credit pool and epochs: directed layers in every mode at both strides, uneven padding, a mode rise inside a split band, rewinds, regroups from PERF to DUAL and from DUAL to TRIPLE, two layers in flight with rewinds into the older one and a restart of the newer one, upsets of either pixel's mode in lane 0's delay line (``upset_even_mode``, ``upset_odd_mode``), a poisoned word followed by an abort in mid-layer, random layers (12 by default, ``+layers=N``) and the resident 56x56, 64-channel layer, whose share of peak it prints. Every output must be written exactly once with the reference accumulator, and every tile's read and write spans must cover the bytes that it reads and writes.
   * - ``dv/unit/safety``
     - ``unit/safety``, ``unit/safety_min`` (without TRIPLE), ``unit/safety_int8`` (without INT4), ``unit/safety_init``
     - The safety unit with the real PE array and drain checker, under "Safety unit" below

Mode state machine in the unit tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The unit testbenches of the command processor, the tile sequencer and the feeder test the mode state machine from the specification. ``unit/cmd`` keeps a cycle-by-cycle model of the state table and compares ``o_mode_state``, ``o_issue_hold``, ``o_flush`` and ``o_tile_mode`` with it in every cycle of every layer of a job without injected faults, with a model of the feeders' chain that empties a random time after the hold rises. Directed cases cover each event of the meeting table: a further rise in DRAIN, REGROUP and RESUME, an escalation in each state, the layer ending in QUIESCE, DRAIN and REGROUP, a job abort in DRAIN, a layer replay, a rise with no layer, a reset in each state, ``i_policy_mode`` and ``i_job_block``. It counts every transition of the table and fails if one is never seen. Its model of the compute side keeps up to two layers in flight, each with its own issue time and write time, and drives ``i_issue_done`` for the newest layer. Against it the testbench checks that a layer starts beside another only after that one's last issue and never with WAIT, that contexts alternate from 0 in each job, that an overlapped start in a higher mode comes in REGROUP with the flush, that the tile mode never falls while a layer is in flight, that a restart names the newest layer and aborts nothing, that an escalation of the older layer lasts until that layer is written, that a job abort cancels both layers, that a layer in flight ending while the next one waits in DRAIN returns the state to RUN and lets the next one start without a regroup, and that with ``LAYER_REPLAY`` set a start that waits for a higher mode behind a layer whose last issue is taken back in QUIESCE (as a depthwise cancel does) restarts nothing and starts in RUN once the issue is done again, while a rise of ``MODE_FLOOR`` in the same sequence restarts the layer in flight. Directed cases of descriptor read-ahead check that a job queued during a self-test pass has its first descriptor read once, before its take, also where the queued job is replaced, and that a read error while reading ahead is not retried during the pass. ``unit/tileseq`` raises the hold at random, rewinds while it is high and raises the mode in the last held cycle, and checks that nothing is offered while held, that every output is covered once, and that the first TRIPLE tile is offered within N/2 + 3 cycles of the hold falling. It also runs chains of six layers in PERF with two layers in flight, the descriptor inverted outside its start cycle, random withdrawal of ``i_may_issue`` and ``i_read_ok``, rewinds into either layer and restarts of the newest one. Its model expects every tile of the older layer before any of the newer, the newer layer again from its first tile after a rewind into the older one, every output of each layer retired once, and read and write spans that cover every byte the tile reads and writes. ``unit/feed`` runs each mode change (PERF to DUAL, DUAL to TRIPLE, PERF to TRIPLE) with a flush once ``o_chain_empty`` is high and bit flips planted in skew registers just before it, checks that no flip reaches the chain outputs and that the new tiles are fed exactly, shows that the same flip does reach the outputs without the flush, and checks that a tile is taken only within 32 operands of the end of the tile ahead. It starts every layer in the other context, feeds pairs of layers back to back with different kernels, channel counts, formats and strides, so that the newer layer's first tile is fetched while the older one's last tile is fed, and checks that no operand enters the chain lanes while ``i_release`` is low.

Drain checker, post-processing and scratchpad
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``unit/drain`` (and ``drain_n4``, ``drain_n32``, ``drain_init``, ``drain_macros``) drives the checker with a model of the array's drain law and of the sequencer. The model keeps the outcome of every issued tile's own results and judges the tiles in tile order at their verdicts, against the epoch floors of that cycle. When the checker reports a retire, a rewind or an uncorrectable tile, or sends a pixel, with none expected, the model judges the oldest tiles not yet judged until one expects that event. A dropped tile reports nothing, so it is judged at a later verdict, which gives the same result because the floors only rise. A judgement that a floor change of the last 4 cycles decides is counted, since the checker may have compared the epoch on either side of the change, and the floor cases below fail on any. Besides the single-layer phases it runs these cases for layer overlap:

* Two layers in contexts 0 and 1 back to back, with faults, parity errors and backpressure. Every retire, rewind and escalation must carry the tile's context, and every fault record the layer id of that context.
* A raise of context 1's epoch floor while tiles of context 0 of the same epoch await their verdict, as a layer restart does. Only the context 1 tile in flight is dropped, and its layer is issued again from its first tile.
* Floor raises while a tile waits for its verdict, in PERF, DUAL and TRIPLE, with post-processing always ready and then ready half the time. Each case runs an older layer of three positions and a newer layer of four in the other context, raises the floors to the new epoch on every rewind, and raises the newer layer's floor as a restart does, which issues that layer again from its first position. The floor rises while the newer layer's second tile waits for its compare with its tag present (DUAL and TRIPLE), while that tile waits for its tag after its last result, while the newer layer's first tile drains behind an older-layer tile that waits for its tag, while the replay of the newer layer's second tile waits for its verdict after one failure, and while the replay of the older layer's last tile waits for its verdict with tiles of the newer layer behind it. A tile of the raised context must be dropped with no retire, rewind, fault record, pixel or corrected vote, and its credit must come back. The aimed tile carries a failure or, in TRIPLE, single-copy differences, so a verdict on it would show. A tile of the other context must be judged as if no floor had risen, so the older-layer tile that waits for its tag is written, and the older-layer replay that fails again escalates PERF and DUAL and replays TRIPLE once more. A dropped replay must not count as a failed attempt, so the next failure at its position is the second, which escalates PERF and DUAL and replays TRIPLE once more. The checker takes the verdict on a tile with a parity error as soon as its tag is present and the tile is the oldest, before its results arrive. Where the floor rises during the compare, the cases therefore fail DUAL and TRIPLE tiles by their copies, and a tile that fails by parity (every PERF tile, and the tag cases of DUAL and TRIPLE) has its tag held back until after the raise. ``unit/drain_floor`` (N = 8, four rounds), ``drain_floor_n4`` (four rounds) and ``drain_floor_n32`` (two rounds) run these cases alone with other seeds. The random phases keep both floors nearly half the epoch range behind the sequencer, where they drop nothing.
* ``i_clear`` in the middle of a tile's drain and in the middle of a verdict. One cycle later every slot, pointer, row strobe and verdict stage must be empty, no pixel, credit, retire, rewind or fault may follow, and a new layer must then run normally.

``unit/drain_array`` (N = 8, and ``drain_array_n32`` and ``drain_array_n32_s5`` at N = 32 with seeds 2 and 5) drives the PE array and the drain checker together through the skewed chain lanes, with 60 tile positions in random modes and a model of the sequencer that issues while it holds credits and goes back to the failing position on every rewind, and post-processing's ready is low a third of the time. On a third of the DUAL and TRIPLE issues that find no upset pending, it flips one accumulator or operand hop register in the middle of the tile. Every pixel must match the accumulators that the testbench computes from the operands, every rewind must name a DUAL position with its fault record, and the recovery outputs must follow the failed attempts at that position: a replay with each rewind, an escalation to TRIPLE on the second failure and no uncorrectable tile. The sequencer model replays an escalated position in its own mode, where the system would replay it in TRIPLE, so it plans no upset on that replay. At the end every position must have retired, every retired tile must have been sent and every credit must have come back. Seed 5 is kept in the list because, without that rule, it upsets three attempts of one position.

``unit/drain_array_map`` (N = 8, and ``drain_array_map_n32`` at N = 32) runs the same bench with 60 PERF positions, one tile at a time, and connects the array's map correction to the checker and the checker's judged-tile flag back to the array. For each new position it forces one map copy to a skip for one cycle, at an offset that steps by two cycles from one position to the next, so that the upsets sweep the tile from its first operand to past its drain window. The testbench marks the tags it has not yet sent, as the feeder does. Every written pixel must match the model unless a map error rose for that tile, a correction must never give both a corrected event and a new map error, and a map error is allowed only where the tile's verdict came before the correction and its drain window was still open. The run must reach corrected events, replays and map errors. After a map error the testbench loads the map again with the array empty.

``unit/spad`` (and ``spad_init``, ``spad_macros``, ``spad_pwr``) drives every client lane of the scratchpad against its own reference memory and checks every response, ECC event and scrub sweep. The testbench keeps each lane's requests from their handshake to their grant as that lane's buffer. In every cycle after the init sweep each lane's ready must be high exactly while its buffer holds fewer than two requests. The grants of the post-processing write lanes are taken from ``o_pwr_grant`` alone, and every other lane's from its bank arbiter. A grant must find a buffered write, the lane's oldest write is applied to the reference memory in the cycle of its grant, and no other access of the bank may be granted in that cycle. Every read checks the data that the grants before it left, so a lost, duplicated, early, late or reordered grant shows as wrong data, as a ready that disagrees with the buffer or as a write left waiting. ``o_pwr_grant`` must be low in reset and during the init sweep. A phase of 40 rounds keeps the other 28 lanes on the banks of the round, so that the write lane buffers fill, while each write lane writes its own word in sequence, with partial masks, and the read lanes poll those words. The rounds block one bank, give the four write lanes one shared word, give each write lane its own blocked bank, or block one bank with gaps on every lane. The phase must see every write lane's buffer full, all four full in one cycle, and one grant for every write taken, and every touched word is read back after each round. ``unit/spad_pwr`` runs 120 such rounds alone, then six resets in mid-round, each once write lane 0's buffer is full, and four rounds after each reset. The testbench takes the cycle and row of each scrub grant from the design to place the scrub in its own model of the words. It checks every sweep for its words, its length and the wait of each scrub access, but not the order in which a bank takes queued words and sweep steps.

``unit/post`` (and ``post_s4``, ``post_init``, ``post_macros``) models the scratchpad's write lanes as buffers of two words with random grants and records a byte when it is granted. For every layer it checks that ``o_tile_written`` pulses once per tile, in order and with the tile's context, only once every byte that the tile's pixels produce is granted, and that ``o_layer_done`` comes with the last tile. For pooled layers it checks in every cycle that ``o_pool_pending_lo`` is at or below the first pooled byte not yet granted. Pairs of layers in contexts 0 and 1 run back to back, the second started at a random tile of the first with its configuration valid in the start cycle only, with pooling on one and a residual add or INT32 output on the other, and a pooled second layer restarted from its first tile after up to three tiles.

One-port RAM bank
~~~~~~~~~~~~~~~~~

``unit/ram`` drives one ``chw_ram_bank`` of 64 words of 72 bits and keeps a model of its words, written in the order of the requests. Every read is compared with the model in the cycle after it, and again in every cycle that holds it. The directed part covers each case of the bank rule that the line buffers make: a read alone and a write alone, a read and a write in one cycle (the write waits one cycle), a read and a write of one word in one cycle (the read returns the old word), reads in two cycles in a row with a write waiting, a new write behind a waiting write, a hold of the read data with a write waiting, the depthwise buffer's stride-2 reads with a two-row fetch, and the pooling buffer's rows of five columns with a stall. Every word is read back after each case. A random part of 20,000 cycles follows both rules of the bank, and the test fails unless it has seen writes meeting a read or hold, writes waiting through a hold and writes queued behind a waiting write. ``unit/ram_macros`` runs the same on three ``fakeram7_256x32`` models, whose output is unknown after a write.

``unit/ram_collide`` (``+collide``) presents a read and a write while a write already waits. It passes only where the bank's assertion ``a_write_room`` fires and the testbench still reaches its summary, which the test runner checks through the entry's ``+expect_assert`` argument. The line buffers' own patterns are checked end to end by ``unit/dw``, ``unit/dw_macros``, ``unit/post`` and ``unit/post_macros``, whose line buffers run on the same banks with their assertions on.

Safety unit
~~~~~~~~~~~

``dv/unit/safety`` runs ``chw_safety`` with the real PE array and drain checker. The testbench computes the pass from the self-test specification alone: the generator states, the byte of every chain lane for every operand, the accumulators of every PE, the checker's compare, vote and fault record rules, and the signature steps of every pixel and verdict. It checks the following.

* Every chain lane in every cycle of a pass, against the operand that row 0 carried floor(i/2) or floor(j/2) cycles before, with the flags, and every tag.
* Every sub-pass signature and ``SELFTEST_SIG`` against the model, and the pass outcome against the package constants.
* That the patterns make exactly the tiles of sub-passes 2 and 5 mismatch and have every output of sub-pass 4 corrected by the vote.
* The pass length against 4,096 cycles, for a clean pass and for a pass ended by time-out when the checker's credits are withheld.
* A pass whose last tag never reaches the checker, so that the tile's results wait there until the time-out. The pass must end within 4,096 cycles as a time-out failure of the last sub-pass, with its fault record, leave the checker empty and be followed by a clean pass. The checker's abort at the time-out is the only thing that empties it.
* A pass in which one data bit of drain lane (0, 0) is flipped on its way into the checker for one cycle of sub-pass 0, where a PERF tile has no copy to compare. Only the signature of sub-pass 0 may move, and the pass must fail without a time-out, with ``FAIL_SUBPASS`` 0, one failure pulse and a fault record of layer 0xFFFF in PERF, and be followed by a clean pass.
* A pass whose first mismatching tile (tile 32) is moved onto the pixel base of the last mismatching tile of the pass before. The abort at each end of a pass must clear that tile's failed attempt, so the moved tile is a first attempt, and the pass must show one replay per mismatching tile, no escalation and the model's signatures.
* A start request while a job runs, the job block through the whole pass, a periodic pass after its interval, and a reset in mid-pass followed by a clean pass.
* ``PERIODIC`` at an interval of 0, which must raise no request or job block and leave ``SELFTEST_BUSY`` clear for three pass lengths, both before and after a pass that a start request runs. At an interval of 1 a cycle with neither job block nor grant must follow a pass, and the next pass must wait for the job taken in that cycle.
* One hold slot per tile, carrying the next operand's bytes with ``valid`` low and ``first`` and ``last`` high on every live lane.
* The clear step in every pass: the clear tile on the lanes without a tag, exactly one clear of every PE 40 cycles after its first slot with the checker's clear in the same cycle and the preload low, and operand hops, products and drain results below row 1 live at that moment, with the checker busy. The clear tile's operands that the generator flushes must leave the lanes with their flags low.
* A clear held at 0 in every PE and in column 0 through a pass, which must fail the pass, and in PE (2, 0) alone, whose outcome is printed, not checked. A result that survives the clear in one PE can reach only one of the checker's three tile-finding lanes, and the checker starts a tile only where two of them are live. The test turns off the array's assertion that a tile's operands never reach a PE after its clear while a clear is held, because a stuck clear breaks it on purpose. The test input of PE (5, 7) held at 1 through a pass, which must fail sub-pass 0 without a time-out.
* Pass-active, grant and the clear source each set alone for one cycle while a job runs, after which no lane select, preload or clear register of the array and no checker clear may be set. The grant dropped for one cycle at the first pixel of a tile, which must abandon the pass with that pixel kept by the self-test, followed by a clean pass, and pass-active dropped for one cycle in the middle of a pass, which must abandon it without a failure, followed by a clean pass. Over the whole run no checker output may leave the self-test.
* Pass-active and then the grant dropped for one cycle in a cycle that starts a tile, once in the trial part and once in sub-pass 1. The pass must be abandoned in that cycle without starting the tile, no self-test tag may leave the generator while no pass runs, and the array must be cleared and handed back under the committed map within 16 cycles, followed by a clean pass.
* Abandons by a rise of the alert early, in the middle of and late in a pass and by a job queued in the first cycle of a pass under the alert level: the clear source within 2 cycles of the cause, the hand-back once the checker is empty, cleared accumulators and drain registers, no failure report, the abandoned status, no pass and no job block while the alert level or its hold-off lasts, and a clean pass once it has fallen. Under the alert level a start request must not block jobs, and no pass may start while a job is queued or running.
* The fault-rate level over 3,000 cycles of random mismatch events against a model of the window and threshold rule, and a zero window.
* The scrub interval with and without the alert, and the sweep count.

It runs in the default build, in the build without TRIPLE, in the build without the INT4 path (``unit/safety_int8``, which compares with ``SELFTEST_SIGNATURE_INT8``) and from a random start state.

Formal proofs
-------------

``make formal`` runs ``dv/formal/run``, which proves every task of every ``dv/formal/*.sby`` file with SymbiYosys, ``FORMAL_JOBS`` tasks at a time (4 by default). The target fails unless every task ends in PASS. A failed, undecided or crashed task fails it, and so does a task that runs longer than ``FORMAL_TIMEOUT`` seconds (1,800 by default). Each property is also written as concurrent assertions and run in the simulator, by the ``formal/`` tests of ``dv/tests.list`` and, for the mode properties, by every top-level test.

.. list-table::
   :header-rows: 1

   * - Task
     - Property
     - Slice and size
     - Kind
     - Simulation
   * - ``copies`` ``class0`` to ``class3``
     - The copies of one output never share a register
     - Two ``chw_array`` instances at N = 4
     - Unbounded, abc pdr
     - ``formal/copies_c0``, ``formal/copies_c1``, ``formal/copies_c2``, ``formal/copies_c3``
   * - ``modes`` ``feed``
     - No tile is fed in two modes, and the last operands of two tiles leave the feeder at least 32 cycles apart
     - ``chw_feed`` and ``chw_cmd_mode`` at N = 4, with the feeder's fetch lanes, read lanes and layer constants cut free
     - Unbounded, abc pdr
     - ``formal/modes``, ``formal/modes_n8``, ``formal/modes_n32``
   * - ``slice`` ``prove``
     - No tile computes in two modes from the router through the PE array
     - ``chw_feed``, ``chw_array``, ``chw_drain`` and ``chw_cmd_mode`` at N = 4, cut free as listed below
     - Unbounded, abc pdr
     - ``formal/slice``, ``formal/slice_n8``, ``formal/slice_n32`` and every top-level test
   * - ``slice`` ``drain``
     - As ``slice`` ``prove``, every tag carries its tile's issue mode, and the drain checker compares, votes and reads the copies of one tile in that tile's mode
     - As ``slice`` ``prove``, with the assertions that ``slice`` ``prove`` proves assumed
     - Unbounded, k-induction by smtbmc with yices at depth 14
     - As ``slice`` ``prove``, and ``formal/slice`` for the helper invariants
   * - ``slice`` ``reach``
     - A TRIPLE tile can retire after a PERF tile under the proof's assumptions
     - As ``slice`` ``prove``
     - Cover, bounded at 40 cycles
     - None

``copies`` feeds a second array the lanes of one class of PEs (row parity, column parity) and other bytes everywhere else, and proves that the drain lanes of that class match the first array. The copies of one output sit in different classes in DUAL and TRIPLE.

``modes`` checks the feeder with ``chw_fv_modes``, which follows the routing mode and tile number of every operand from the router along a line as deep as each chain lane's skew. The checker requires three things. Every chain lane at the array input carries one tile number in one routing mode from a first flag to its last flag. The lanes of one skew depth carry the same flags in the same cycle, except lane (odd, 1), which carries nothing in TRIPLE. Every tag returned to the drain checker names the oldest tile whose last operand has left the longest skew line, with the mode its operands were routed in. The feeder with its mode checker, ``chw_fv_feed``, reads the router stage by hierarchical reference. The harness also asserts that the last operands of two tiles leave the feeder at least ``MIN_TILE`` (32) cycles apart, which the ``slice`` tasks assume in a weaker form. The flush of the feeder and the issue hold come from the mode state machine ``chw_cmd_mode``, whose ``i_chain_empty`` is the feeder's ``o_chain_empty``, so the flushes follow its rise, hold, DRAIN and REGROUP. The harness offers a tile only while ``o_issue_hold`` is low, as ``chw_tileseq`` does. It assumes a reset in the first cycle, valid modes, tile numbers that count up by one per tile handed over, and a high ``o_chain_empty`` in the cycle of the flush. That last assumption is needed because the fetch lanes' idle flags are cut free, so the empty flag of the slice may fall in the cycle between the end of DRAIN and the flush. In the full design ``chw_top`` asserts that it does not, in simulation. The tile stream and its modes and contexts, the layer starts, the abort and the scratchpad inputs are free. The mode sources of ``chw_cmd_mode`` are free too (floor, alert, policy and escalation modes, the layer replay, the change request, the busy contexts and their minimum modes, the layer done, running and leave flags and the job state), because they come from descriptors, registers, the alert pin and the drain checker, and the proof should hold for any value of theirs. The alert hold-off is tied to 3 cycles, which loses nothing because the alert input itself is free. ``i_release`` is tied high, since the feeder is the only engine in the slice.

``slice`` continues the same tiles through ``chw_array`` and ``chw_drain``. The harness ``chw_fv_modes_slice`` drives ``chw_fv_slice``, which holds the feeder, the array and the drain checker as ``chw_top`` connects them, with the mode state machine, the issue hold and the flush as in ``modes``. ``chw_fv_modes_array`` follows each operand's tile and mode along the activation, weight and drain chains of the array, and ``chw_fv_modes_drain`` follows each drained result through the drain checker's capture, row steps, compare flags, slots and readout. Both read the flags of every PE and the drain checker's strobes, slot pointers and readout stages by hierarchical reference. A tile is named by the low three bits of its tile number, which tell apart every tile between hand-over and release, because the drain checker's four credits bound them. The assertions are these.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Requirement
   * - ``a_pe_operand_pair``
     - A PE's operand flags are valid exactly when an operand of a tile reaches it. Its activation and weight belong to the same tile and mode, and their bytes are those that left the router for that PE in the cycle of the flags.
   * - ``a_pe_one_tile_mode``
     - Every product that a PE accumulates after a first flag belongs to the tile and mode of that first flag, until its last flag.
   * - ``a_pe_drain_follows``
     - A PE's shadow holds a result exactly where a finished tile is expected on its drain chain.
   * - ``a_fill_capture``, ``a_fill_start_tile``
     - The drain checker captures results exactly where the array drains them, and starts a slot on a result of PE (0, 0).
   * - ``a_compare_one_tile``
     - Each row step of a column pair compares and votes results of the slot's tile alone: all four copies, or in TRIPLE three of them with PE (odd, odd) idle.
   * - ``a_flags_one_tile``
     - The compare flags gathered into a slot come from row steps of that slot's tile.
   * - ``a_judge_tile_mode``
     - A slot is judged with the tag and mode of the tile whose results it holds.
   * - ``a_read_tile_mode``, ``a_vote_tile_mode``
     - Every row step is read only after the slot's tile has written it, and its copies are selected or voted by that tile's mode.
   * - ``a_tag_issued_mode``
     - Every tag reaches the drain checker with the mode its tile was handed over in.

The harness assumes what ``modes`` assumes, and in addition that a tile is offered only while a credit is free, with a credit per drain checker slot returned by ``o_credit_return``, and that after an abort no tile is offered until the slice is idle, as the command processor starts no layer before the compute units are idle. The lane parity checks are cut free, and so is the drain checker's compare verdict (``head_miss`` and ``head_corrected``), which only the operand and result bytes decide, so every tile may pass, fail or show a parity error. The fetch lanes' bytes are free, and so are the feeder's operand counter and its spacing counters. In their place the harness assumes that the last operands of two tiles leave the feeder at least ``2N + 4`` (12) cycles apart, fewer than the 32 that ``modes`` proves, so that two tiles fit in a shorter proof. The drain checker's epoch floors, layer numbers and pixel output ready are free.

``slice`` ``prove`` proves the feeder's and the array's assertions without a bound. abc pdr does not decide the drain checker's assertions and ``a_tag_issued_mode`` in practical time, even with the feeder's and the array's mode assertions assumed, so ``slice`` ``drain`` proves them by k-induction. The two tasks are joined by assume-guarantee. ``slice`` ``drain`` assumes every assertion of ``chw_fv_modes`` and ``chw_fv_modes_array``, and ``slice`` ``prove`` proves exactly these on the same slice under the same harness, assuming nothing that ``slice`` ``drain`` proves. Induction needs helper invariants on the drain checker's slot table and pointers, its fill and readout stages, the feeder's queues and the credits. ``chw_fv_slice_lemmas`` asserts them, and ``slice`` ``drain`` proves them together with the drain checker's assertions, each one assumed in the steps before the one it is proved in. The induction step closes after 12 cycles, and the task runs to a depth of 14. ``slice`` ``reach`` shows that a TRIPLE tile can retire behind a PERF tile.

.. list-table::
   :header-rows: 1

   * - Helper invariant
     - Requirement
   * - ``seq_ok``
     - Tiles are handed over with tile numbers that count up by one. The harness asserts, in the proof alone, that the invariants count them as it does.
   * - ``fifo_ok``, ``marker_ok``
     - The feeder's tile queue and tag queue keep their pointers in step with their counts. The tag queue holds at most one tag, and one tag for each last operand between the router and the tag output.
   * - ``credit_ok``, ``count_ok``
     - A credit is offered only while one is free and no refill is due. The free credits, the credit being returned, the tiles alive and the tiles dropped by an abort before their tag add up to the 4 slots, and tiles are dropped only during a refill. A tile is alive from its hand-over until its slot is released, in the tile queue, as the tile being fed, in the tag queue, at the tag output or in a slot with its tag.
   * - ``ring_tag_ok``, ``ring_start_ok``, ``lockstep_ok``
     - The slots with a tag and the started slots lie in ring order from the release pointer up to the tag and fill pointers. A tile's results start one cycle after its tag arrives, so the fill pointer equals the tag pointer except in that cycle.
   * - ``slot_id_ok``, ``feed_id_ok``, ``issued_ok``
     - The tiles alive carry consecutive tile numbers in ring and queue order up to the last tile handed over, less the tiles that an abort dropped. Every tag in the feeder carries the mode recorded for its tile at hand-over.
   * - ``slot_ghost_ok``, ``slot_tag_ok``
     - The checker follows a tile in a slot exactly while the slot has started, and that tile has the tile number and mode of the slot's tag.
   * - ``flags_ok``, ``fill_ok``, ``rows_ok``, ``hold_ok``
     - A slot is filled only once started and stays unfilled only while a fill stage works on it, and every fill stage works on a started slot that is not filled. The count of written row steps belongs to one of the two tiles started last, and every written row step of a started slot holds that slot's tile in the checker.
   * - ``order_ok``, ``sweep_ok``, ``sweep_slot_ok``
     - Slots are decided in ring order, and a decided slot has its tag and its results. The abort flush and the sweep come with a refill, the feeder holds no tile during the flush and no tag in its last cycles, and the sweep starts with the fill and the tag path empty and frees only discarded slots without an unsent commit.
   * - ``read_ok``, ``out_ok``, ``stages_ok``
     - The readout reads only started slots with a tag, and the checker's readout stages follow the readout's valid flags and modes. Every readout stage holds a pixel of a committed slot that is not yet sent, and no pixel of a slot follows its last pixel.

The helper invariants are written for N = 4, where a tile's tag reaches the drain checker one cycle ahead of its first results. At larger N the tag can come later, so ``chw_fv_slice`` holds them at N = 4 only, where ``formal/slice`` runs them as concurrent assertions. A copy of ``chw_fv_slice_lemmas`` with one invariant changed fails ``formal/slice``.

The simulation tests run ``chw_fv_slice`` with the scratchpad model of the feeder testbench, 24 layers of random tiles in random modes, a flush after ``o_chain_empty`` before about a quarter of the tiles and at the end of every layer, an abort in a third of the layers and random stalls of the pixel output, at N = 4, 8 and 32. Every top-level test also runs the checkers of ``chw_fv_modes_path``, which ``chw_fv_slice`` instantiates and ``chw_fv_modes_top`` binds into ``chw_top`` in ``dv/tb/tb.f`` and ``dv/tb/tb_min.f``. There the self-test's operands and the depthwise engine's results are marked as coming from outside the slice. They must stay apart from the slice's tiles, but their modes are not checked. The top-level checkers stop until the next reset once the testbench flips a bit in a PE or chain lane register, because such a flip changes bytes or flags on purpose. A copy of the feeder with one more skew stage on the weight chains, a copy of the readout that takes the mode of its request stage into the vote, and a copy of the drain checker that writes each tag into the slot after its own each fail ``formal/slice``. So does a copy whose judge takes the mode of the slot being read instead of the slot being judged, once a third of the layers stall the pixel output long enough that a tile is judged while an older tile of another mode is still read. ``slice`` ``drain`` does not pass on that copy either: its base case finds no failure within 14 cycles, and its induction step fails on ``a_judge_tile_mode``.

These proofs leave out the following:

* The tile sequencer and the rest of the command processor. The proof takes any tile stream that respects the issue hold and the credits, so a tile may carry any mode rather than ``o_tile_mode``.
* The checker input select of ``chw_layer_ctl``, whose release is tied high, and the self-test and depthwise inputs of the array and the drain checker.
* The routing table inside ``chw_feed_route``. The mode of an operand is the mode given to the router, and the bytes are checked against the router's output, so a wrong routing table is found by the feeder's unit tests, not by the proof.
* The compare and vote results themselves, which depend on bytes. The proof shows which copies are compared and voted, not that the comparison is right.
* The fetch lanes, read lanes and layer constants, which are free in the proof.
* The place of the readout's read pointer in the ring, which no helper invariant states.

Test lists
----------

Every test except the shards of ``make fault_campaign`` stands in ``dv/tests.list``, which ``make regress`` runs in full and which a release must pass. ``make test``, which CI runs, takes the fast list, the tests of ``dv/tests.list`` that ``dv/tests_fast.txt`` names. The fast list holds every unit and formal simulation test, the top-level tests of every feature, the measurement of each target (``top/perf_target``, ``top/alert``, ``top/dw_alert``, ``top/selftest_clean`` and ``top/selftest_abandon``), the error tests, reset under traffic, the random-start runs and the reduced build. The random and fault-injection tests run there in shorter forms, which are tests of their own in ``dv/tests.list`` (their names end in ``_short``), and some tests of the default build run there at N = 4 or N = 8 only. The tests below run in ``make regress`` only, with the test of the fast list that keeps their feature in CI. ``make coverage`` runs a subset of its own in Verilator, given under "Code coverage".

.. list-table::
   :header-rows: 1

   * - Tests in ``make regress`` only
     - In the fast list instead
   * - ``top/random_layers``, ``top/random_layers_s2``, ``top/cin_small``, ``top/kernel_sweep``
     - ``top/random_layers_short`` (6 layers instead of 16), ``top/onnx_cases``
   * - ``top/smoke``
     - ``top/smoke_n4``, ``top/random_layers_short``
   * - ``top/overlap_random``, ``top/overlap_random_s2``, ``top/overlap_network``, ``top/overlap_faults``, ``top/overlap_conv_dw``, ``top/overlap_dw_conv``, ``top/overlap_dw_span``, ``top/overlap_paced``, ``top/overlap_mode_rise``, ``top/overlap_fetch_walk``, ``top/rate_rewind_overlap``, ``top/dw_rate_rewind``, ``top/switch_sweep``, ``top/switch_sweep_engines``, ``top/switch_sweep_jobs``, ``top/switch_sweep_pulse``
     - ``top/overlap_chain``, ``top/overlap_layer_replay``
   * - ``top/dw_random``, ``top/dw_network``, ``top/dw_escalate``, ``top/dw_perf``, ``top/dw_ecc_double``, ``top/dw_replay``, ``top/dw_padded_s2_narrow``
     - ``top/dw_random_short`` (5 layers instead of 15), ``top/dw_alert``, ``top/dw_onnx``, ``unit/dw``
   * - ``top/fault_inject``
     - ``top/fault_inject_short`` (1 flip per class and mode instead of 6)
   * - ``top/dw_fault_inject``, ``top/dw_fault_inject_short``, ``top/dw_stream_flip``, ``top/dw_stream_flip_short``
     - ``top/fault_inject_short``, ``unit/dw``
   * - ``top/soak``, ``top/soak_s2``, ``top/soak_s3``, ``top/soak_s11``, ``top/soak_s14``, ``top/soak_irq_s2``
     - the feature tests of the fast list, one at a time
   * - ``top/int4_odd``, ``top/pool``, ``top/residual``, ``top/raw_int32``, ``top/int4_odd_n8``, ``top/smoke_n8``
     - ``top/int4_odd_n4``, ``top/pool_n4``, ``top/residual_n4``, ``top/raw_int32_n4``, ``top/random_layers_short``
   * - ``top/modes``, ``top/modes_n4``
     - ``top/modes_n8``
   * - ``top/padded_s2_narrow_n4``, ``top/padded_s2_narrow_n8``, ``top/padded_s2_dual``
     - ``top/padded_s2_narrow``
   * - ``top/perf_target_p3``, ``top/perf_target_p6``
     - ``top/perf_target`` (placements 0 to 2)
   * - ``top/queue_full``, ``top/stop_idle``, ``top/ecc_abort_address``, ``top/queue_records_full``, ``top/record_pop_race``, ``top/fault_pop_race``, ``top/flush_read_ahead``
     - ``top/err_desc_read``, ``top/err_load``, ``top/err_store``, ``top/err_desc``, ``top/err_range``, ``top/ecc_partial_double``
   * - ``top/feed_mode_flip``, ``top/fault_rate``, ``top/mode_replay_regroup``
     - ``top/fault_inject_short``, ``top/replay_escalate``
   * - ``top/layer_replay``
     - ``top/overlap_layer_replay``
   * - ``top/mode_walk``, ``top/mode_rise_rise``, ``top/mode_last_tile``, ``top/mode_abort_drain``, ``top/mode_skew_flush``, ``top/mode_parity_escalate``, ``top/mode_alert_boundary``
     - ``top/alert``, ``top/mode_alert_last_drain``, ``unit/cmd``
   * - ``top/mode_reset``, ``top/selftest_reset``, ``min/reset_mid``
     - ``top/reset_mid``, ``top/mode_reset_r1``
   * - ``top/selftest_smoke``, ``top/selftest_jobs``, ``top/selftest_stuck``, ``top/selftest_periodic``, ``top/selftest_alert_periodic``, ``top/selftest_push_start``
     - ``top/selftest_clean``, ``top/selftest_abandon``, ``unit/safety``
   * - ``top/repair_pe_act``, ``top/repair_pe_wgt``, ``top/repair_pe_prod``, ``top/repair_pe_acc``, ``top/repair_pe_shadow``, ``top/repair_pe_drain``, ``top/repair_pe_n8``, ``top/repair_pe_n4``, ``top/repair_spare_pair``, ``top/repair_two_pairs``, ``top/repair_voter``, ``top/repair_trial_rotate``, ``top/repair_trial_rotate_n8``
     - ``top/repair_pe_short``, ``top/repair_spare``, ``top/repair_perf_job``
   * - ``top/scrub_correct``, ``top/scrub_partial``, ``top/scrub_sweep``
     - ``top/scrub_double``, ``unit/spad``
   * - ``min/random_layers``, ``min/modes``, ``min/xfer_int4``, ``min/int4_out``, ``min/err_load``
     - ``min/random_layers_short`` (4 layers instead of 12), ``min/smoke``, ``min/refused``
   * - ``min/range_readers_poison``, ``min/residual_pitch_low``, ``min/ignored_fields``
     - the ``top/`` forms of the same tests, ``min/smoke``
   * - ``top/range_tail_xfer``, ``top/range_tail_dw``, ``top/range_tail_exact``, ``top/range_tail_resume``, ``top/range_tail_ignored``, ``min/range_tail_xfer``, ``min/range_tail_conv``, ``min/range_tail_exact``, ``min/range_tail_jobs``, ``min/range_tail_resume``, ``min/range_tail_ignored``
     - ``top/range_tail_conv``, ``top/range_tail_jobs``, ``top/range_load_tail``, ``top/range_xfer_index``, ``top/range_conv_tail``
   * - ``top/stop_sweep_read``, ``top/stop_sweep_write``, ``top/stop_sweep_scrub``, ``top/stop_sweep_conv``, ``top/stop_sweep_dw``, ``top/stop_sweep_dw_b``, ``top/stop_sweep_queue``, ``top/stop_sweep_selftest_start_b`` to ``_f``, ``top/stop_sweep_selftest_end`` to ``_d``, ``top/stop_sweep_reset``, ``top/stop_sweep_reset_b``, ``top/selftest_periodic_low``, ``top/selftest_periodic_low_b``, ``top/selftest_periodic_alert``, ``top/selftest_periodic_alert_b`` and the ``min/`` forms of the ``STOP`` and periodic self-test tests
     - ``top/stop_sweep_selftest_start``, ``top/stop_meet``, ``top/stop_fetch_idle``, ``top/selftest_interval_zero``, ``min/stop_fetch_idle``
   * - ``top/spad_one_bank``, ``top/spad_rmw_halves``, ``top/spad_every_bank``, ``top/spad_scrub_contention``, ``top/spad_range_contention``, ``top/post_residual_banks``, ``top/post_pool_wide``, ``top/post_pool_wide_modes``, ``top/post_int32``, ``top/post_back_to_back``, ``top/post_pool_abort``, ``top/perf_scrub_interval``, ``min/spad_one_bank``, ``min/spad_rmw_halves``, ``min/post_pool_abort``, ``min/perf_dma_beats``
     - ``top/perf_dma_beats``, ``top/perf_init_sweep``, ``unit/spad``, ``unit/post``
   * - ``top/repair_write_job``, ``top/repair_alert_confirm``, ``top/repair_stream``, ``top/repair_map_flip``, ``top/fault_campaign_map_short``, ``top/perf_target_map``
     - ``top/repair_stream_short`` (8 jobs instead of 16), ``top/repair_reset_confirm``, ``top/repair_map_flip_short``

The processor time of each test on two cores is kept in ``dv/test_times.tsv``.

Code coverage
-------------

``make coverage`` runs, in Verilator, the tests of ``dv/tests.list`` that ``dv/coverage/tests.txt`` names, a subset chosen so that it reaches the targets below alone, and measures line and branch coverage of ``rtl/`` and the cover points below. The subset holds ``unit/cmd``, ``unit/safety``, ``top/smoke``, ``top/random_layers_short``, ``top/int4_odd``, ``top/pool``, ``top/err_load``, ``top/err_desc``, ``top/err_range``, ``top/queue_full``, ``top/ecc_double``, ``top/random_init``, ``top/replay_escalate``, ``top/padded_s2_narrow``, ``top/padded_s2_dual``, ``top/mode_alert_last_drain``, ``top/mode_parity_escalate``, ``top/overlap_chain``, ``top/scrub_correct``, ``top/scrub_double``, ``top/dw_random_short``, ``top/dw_replay``, ``top/dw_padded_s2_narrow``, ``min/smoke``, ``min/refused``, ``min/err_load`` and ``min/random_layers_short``.

Its script, ``dv/coverage/run``, builds each pair of file list and build options once, with assertions on and the testbench files left out of the count by ``dv/coverage/verilator.vlt``, and adds the cover-point bind modules of ``dv/coverage`` to every build that contains their design module. The same file keeps ``chw_pe`` from being inlined, which shortens the C++ of the top-level model. The C++ is compiled at ``-O1`` (``COVERAGE_OPT_TOP``, ``COVERAGE_OPT_UNIT`` and ``COVERAGE_OPT_REDUCED`` set the level of the top-level, unit and reduced-build testbenches, and ``make coverage`` sets the last to ``-O0``), with ``--x-assign fast`` and ``--x-initial unique``. ``make coverage`` builds one testbench at a time (``COVERAGE_BUILD_JOBS``) and runs ``COVERAGE_JOBS`` tests at once, the longest first by the processor times in ``dv/coverage/times.tsv``. Each test gets its seed as ``+verilator+seed`` and ``+seed``, an error limit high enough that a failed check does not stop the run, and ``+cases`` pointing to the ONNX cases in the build folder. A test with ``--random-init`` in the list runs with ``+verilator+rand+reset+2``, which draws the start state of every variable of the model, not only of the named module. A test passes as in ``make test``, by its exit status and a summary line without failed checks. Builds, logs and coverage files are kept in ``build/coverage``. ``dv/coverage/run --reuse`` keeps the testbenches already built, and ``--report-only`` reports again from the coverage files there.

``dv/coverage/shortened`` gives a test a shorter form in the coverage run, where each argument replaces the test list's own value of that plusarg or is added, and a shortened test still checks every output against the model. Its one entry, ``top/modes_n4`` with ``+modes_alert_size=8``, acts only when ``dv/coverage/run`` runs without ``--names`` over the whole list, because that test is not in the subset.

A line of ``rtl/`` is counted once, however many instances and builds contain it, and is covered when any test executes it. The branches are the arms of every ``if`` and ``case``, with an arm that holds no statement included. The figures are given for the default build (the points of ``dv/tb/tb.f``), for the reduced build (the points of ``dv/tb/tb_min.f``) and for both together, in total and per unit, where a point is covered by a hit from any test of the list, unit tests included. The target is 90% of the lines and 90% of the branches of each. The target fails when a figure is under 90%, a build or a test fails (a test listed in ``doc/known_issues.rst`` by ``test NAME`` or, for a failure in Verilator alone, ``coverage test NAME`` is excepted where it fails only as its entry allows), a coverage file cannot be parsed, an exclusion matches no line, or a cover point is never hit. A missed figure or an unhit cover point that ``doc/known_issues.rst`` lists (an entry beginning with ``coverage lines BUILD``, ``coverage branches BUILD`` or ``cover c_NAME``) is printed as a KNOWN MISS and does not fail ``make coverage``, but the target stays missed. The points that no test reaches are written to ``build/coverage/missed.txt``, and the report lists the 20 files with the most missed branch arms.

Every exclusion is one line of ``dv/coverage/exclusions``, with the file, the text of the excluded source line and the reason. A rule covers every line of the file with that text, so it follows the line when code above it moves. A rule on one of the cover-point files of ``dv/coverage`` names the label line of a cover point, which is then reported with its hits but may stay at zero.

Cover points
------------

The cover points of the design are cover properties in bind modules under ``dv/coverage``, bound into the modules below. Each is counted over every instance and every test.

.. list-table::
   :header-rows: 1

   * - Bound into
     - Cover points
     - Condition
   * - ``chw_cmd``
     - ``c_mst_run_quiesce``, ``c_mst_quiesce_drain``, ``c_mst_quiesce_run``, ``c_mst_drain_regroup``, ``c_mst_drain_regroup_layer_replay``, ``c_mst_drain_run``, ``c_mst_regroup_resume``, ``c_mst_regroup_run``, ``c_mst_resume_run``, ``c_mst_resume_quiesce``
     - A transition of the mode state machine from one cycle to the next, with the move into REGROUP taken with and without ``LAYER_REPLAY``, and the return to RUN when the layer ends in QUIESCE, DRAIN or REGROUP
   * - ``chw_cmd``
     - ``c_job_ok``, ``c_abort_bus_error``, ``c_abort_poison``, ``c_abort_desc_error``, ``c_abort_mismatch``, ``c_abort_selftest``, ``c_abort_range_error``
     - A completion record with that status
   * - ``chw_cmd``
     - ``c_int4_odd_channels``
     - A convolution layer starts with INT4 operands and an odd ``C_IN``
   * - ``chw_cmd``
     - ``c_pool_max_2x2``, ``c_pool_max_3x3``, ``c_pool_avg_2x2``, ``c_pool_avg_3x3``, ``c_out_int8``, ``c_out_int4``, ``c_out_int32``
     - A layer starts with that pooling kind or output format
   * - ``chw_drain``
     - ``c_tile_perf``, ``c_tile_dual``, ``c_tile_triple``
     - A tile tag in that mode reaches the checker
   * - ``chw_drain``
     - ``c_replay``, ``c_replay_mismatch``, ``c_escalate_dual``, ``c_escalate_triple``, ``c_replay_uncorrectable``, ``c_vote_corrected``
     - A replay, a mismatch on the replay (the escalation), an escalation to DUAL or TRIPLE, a third mismatch, a vote that outvoted a copy. ``mode_parity_escalate`` aims at ``c_escalate_dual``, since only a parity error can fail a PERF tile.
   * - ``chw_safety``
     - ``c_selftest_pass``, ``c_selftest_fail_signature``, ``c_selftest_fail_timeout``, ``c_selftest_clear_step``
     - A self-test pass ends passed, failed on its signature, or failed by its time-out, and the clear step pulses the clear
   * - ``chw_spad_bank``
     - ``c_scrub_clean``, ``c_scrub_corrected``, ``c_scrub_uncorrectable``
     - A scrub read reaches the write-back stage with no error, a corrected error or a double-bit error
   * - ``chw_top``
     - ``c_padded_s2_last_tile_dual``, ``c_padded_s2_last_tile_triple``, ``c_dw_padded_s2_last_tile_dual``, ``c_dw_padded_s2_last_tile_triple``
     - The last tile of a padded stride-2 convolution or depthwise layer issued in DUAL or TRIPLE
   * - ``chw_top``
     - ``c_alert_last_drain``
     - ``i_rad_alert`` rises in a cycle with a valid drain lane into the checker, and the next cycle has none
   * - ``chw_top``
     - ``c_weight_double_error``
     - A weight feeder read returns a poisoned word
   * - ``chw_top``
     - ``c_two_layers_in_flight``
     - A compute layer starts while the compute units still hold tiles of the layer before

The report also lists the hits of the cover properties written in the RTL (for example the mode state cover points of ``chw_cmd``), for information. They do not gate the target. The simulator does not report the hits of the ``cover property`` statements in ``chw_cmd``, so ``unit/cmd`` counts the mode states and transitions itself and fails where one is never reached.

The stimulus covergroups are in class ``chw_cov`` of the testbench.

.. list-table::
   :header-rows: 1

   * - Covergroup
     - Cover points and crosses
   * - ``cg_layer``
     - ``cp_kernel_h``, ``cp_kernel_w``, ``cp_stride``, ``cp_padded``, ``cp_int4``, ``cp_odd_c_in``, ``cp_c_in``, ``cp_out_fmt``, ``cp_pool``, ``cp_pool3``, ``cp_res``, ``cp_clamp``, ``cp_mode``, ``x_kernel_stride``, ``x_int4_fmt``, ``x_pool_kind``
   * - ``cg_xfer``
     - ``cp_dir``, ``cp_align``, ``cp_run``, ``x_dir_align``
   * - ``cg_status``
     - ``cp_status``
   * - ``cg_reset``
     - ``cp_phase``
   * - ``cg_fault``
     - ``cp_kind`` (activation, weight, product, accumulator), ``cp_mode``, ``cp_outcome`` (idle, no effect, effect), ``x_kind_mode_outcome``
   * - ``cg_alert``
     - ``cp_phase`` (mid-layer, last drain cycle, before a layer start, hold-off)
   * - ``cg_rise``
     - ``cp_rise`` (alert, ``MODE_FLOOR`` and escalation without restart, alert and ``MODE_FLOOR`` with ``LAYER_REPLAY``)
   * - ``cg_overlap``
     - ``cp_boundary`` (``CONV`` or ``DWCONV`` on each side of a boundary without ``WAIT``), ``cp_chained`` (the later layer reads the earlier one's output), ``x_boundary_chained``
   * - ``cg_window``
     - ``cp_event`` (mismatch, escalation, uncorrectable tile, ``LAYER_REPLAY`` restart, poison, bus error, descriptor error, reset and alert, each met with two layers in flight)

Stuck-at coverage of the self-test
----------------------------------

``make stuck_at`` runs outside CI. It synthesizes ``chw_pe``, the drain chain tail PE (``chw_pe`` with ``DRAIN_TAIL`` set, through the wrapper ``dv/stuck/chw_st_pe_tail.sv``) and ``chw_drain_vote`` alone into flat netlists of ASAP7 cells and runs the safety unit testbench with a bind probe (``dv/stuck/chw_st_capture.sv``). The probe writes the inputs of eight PEs in every cycle up to the end of the first pass, and the inputs of all 16 voters in every cycle of that pass in which the vote enters a pixel sent to the signature. It then simulates stuck-at faults on each netlist with kyupy (``dv/stuck/stuck_at.py``). The eight PEs are the four corners and the interior quad (14, 16), (14, 17), (15, 16) and (15, 17), one PE of each copy class in each group. The corners (0, 0) and (0, 31) and the quad run on the ``chw_pe`` netlist. The corners (31, 0) and (31, 31) sit at the far ends of their drain chains, where the array builds the PE without a drain input, and run on the tail netlist. (15, 17) is the idle PE of a TRIPLE quad.

Each cell is written as simulator primitives, a fault sits on any line of that description, including fanout branches and lines inside a complex cell, and both stuck-at values are simulated. The netlist is simulated cycle by cycle over the whole pass, from an all-zero state through reset, with the flip-flops fed back. A fault counts as detected for a PE where any output of that PE (its activation, weight and drain chain outputs) differs from the fault-free netlist in any cycle, whatever its valid bits, and for a voter where its vote differs in any captured cycle. This takes an output difference as detection by the pass and does not follow it through the neighbouring PEs and the drain checker into the signature. Every fault of both netlists is simulated (``STUCK_PE_SAMPLE`` = 0, the default), with ``STUCK_WORKERS`` processes, and the target prints the coverage of each PE and voter and the worst and mean figure with their fault counts.

The simulator models a flip-flop without its clock, so a stuck-at fault on a clock line cannot be injected. A clock line stuck at either value stops every flip-flop behind it, which then keeps its value. Such a fault is counted as detected for a PE only where both stuck-at faults on the output of every flip-flop behind that line are detected for it, and as undetected otherwise.

Synthesis sometimes ties two inputs of a cell to one net, for example an AO32 cell used as an AO22. On an AND-type gate with tied inputs a stuck-at-1, and on an OR-type gate a stuck-at-0, on a branch that feeds only one of the tied pins leaves the gate's function unchanged, so no pattern can detect it. The script finds these redundant faults from the netlist's structure and does not simulate them. It prints two figures for each netlist: the fault coverage, over every fault with the redundant ones counted as undetected, and the test coverage, over the faults that are not redundant. It fails unless the worst test coverage reaches 95%.

The target of at least 95% is judged on the test coverage, as automatic test pattern generation reports it, and the fault coverage is reported beside it. The script lists the redundant faults by class and the faults that no sampled instance detects by the registers or ports they feed and come from.

The faults that are not redundant and that no sampled PE detects fall into four causes, sorted from the registers that each fault feeds and comes from. Only the first cannot be reached in the array at all.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Cause
     - Reached in the array
   * - Stuck-at-1 on the shift select of the drain register's input multiplexer. It shows only where the drain input holds non-zero data while the PE loads its result. The drain chain holds only the zeros shifted in from its tail by the time a PE loads, because loads are at least N cycles apart.
     - No
   * - Accumulator adder and first-sum select, between the product, first-flag and accumulator registers and the accumulator and drain registers
     - Not known. Job operands reach these gates, and no proof of their redundancy was run.
   * - Clear and reset of the operand flags: the hop flags and the product stage flags, which the clear step meets in these PEs with neither a first, a last nor an INT4 operand in flight, and the reset input stuck at 1, which a run from an all-zero state cannot show
     - Yes, on an abandon, in the clear step at other PEs and on a reset
   * - Multiplier, between the operand hop registers and the product register
     - Not known, as for the accumulator

A product or flag that survives the clear without ``last`` only changes the accumulator of the cleared tile, which the next tile's first operand overwrites, so it never reaches an output.

Mutants
-------

``make mutants`` runs ``dv/mutants/run``, which applies each row of ``dv/mutants/mutants.tsv`` to a copy of the tree and runs the row's test on it. The rows are deliberate test bugs, never switches in the product. ``dv/mutants/draw`` draws new lines with ``shuf`` and takes each one's fault from a fixed list of operators, and later draws only add rows. A mutant is killed when its test builds, runs and fails. A row whose line is no longer in its file is reported as gone (rows 1, 29 and 38). With ``SINCE=REV`` set, ``dv/mutants/draw`` draws only from the lines added or changed since commit REV, and with ``ROWS="ID ..."`` set, ``dv/mutants/run`` runs only the rows named.

A survivor fails the target unless ``doc/known_issues.rst`` lists it, as a known survivor (``survivor N``) or as a waived mutant (``mutant N``). At most two mutants may be waived, and ``make mutants`` runs the equivalence job of each waived one (``dv/mutants/m32.eqy`` and ``dv/mutants/m36.eqy``) and fails where it does not pass. ``dv/mutants/m48.eqy`` holds the equivalence job of survivor 48, which ``make mutants`` does not run because two mutants are waived already. Once ``dv/mutants/run`` has made the mutant copy, you run it from the repository root with ``eqy -f dv/mutants/m48.eqy -d build/eqy_m48``. Mutants 71, 92 and 93 are proved equal to the design by the yosys scripts ``dv/mutants/m71.ys``, ``dv/mutants/m92.ys`` and ``dv/mutants/m93.ys`` rather than by eqy, which gave no answer on ``chw_safety_diag`` after ten minutes and splits the scratchpad into partitions too large for its SAT strategy. You run them the same way with ``yosys -s dv/mutants/m92.ys``, and ``make mutants`` does not run them.

Known limits
------------

The ``modes`` test checks results and ``STATUS.EFF_MODE`` in DUAL and TRIPLE and injects no fault. Compare, vote, replay and escalation are checked by ``fault_inject`` and ``replay_escalate``.

In the PE the fault tests flip the operand hops, the product and the accumulator only. The PE's operand flag hop, the drain shadow registers and the drain checker's own registers are not flipped. The outside count is a hint only. Operands reach the far PEs some cycles after PE (0, 0), so a flip near a tile boundary can be classed with the wrong tile, and the mapping of DUAL copies to columns is assumed, not read from the design.

The depthwise tests assume that the engine's ``o_tag_valid`` is high for one cycle per tile.

``fault_inject`` cannot tell whether a DUAL flip corrupted a copy. It relies instead on the output monitor: a corrupted copy that escaped the compare would be written with a wrong value and fail the test. The shape of PERF corruption (one output for a product or accumulator, a column for a weight hop, a row for an activation hop) is printed, not checked. The growth of ``CNT_MISMATCH`` per flip is printed and not compared with the number of corrupted outputs.

``replay_escalate`` finds the tile that reaches the array by counting tile starts at PE (0, 0). It assumes that the feeder feeds every tile it has taken, in order.

The output monitor tells the writes of two layers in flight apart by address, so the overlap tests never give two overlapped layers output tensors that share a byte. A restarted layer is checked for at most one write per run, not for a single write in its last run, because a tile of the first run that post-processing has already taken can still be written after the restart.

``overlap_faults`` aims its first flip by timing: half a tile after the second layer starts, PE (0, 0) is taken to hold the first layer's last tile, which the feeder took at most 32 operands before. It then finds the replays by their position in the feeder's tile order, assuming like ``replay_escalate`` that the feeder feeds every tile it has taken, in order. Where the aim misses, the check of the fault records' layer ids fails.

The overlap tests require that every boundary without ``WAIT`` starts the next layer while the previous one is in flight. They therefore fail on a design that runs one layer at a time, with every output check passing.

``soak`` polls for its completion records every 200 cycles and does not check ``o_irq``. With ``+soak_irq`` it waits for the interrupt instead, which only ``top/soak_irq_s2`` does. Waiting for the interrupt moves the test's pushes, so the run meets layer boundaries at other times than the polling runs do. Its flips are judged by round totals, not flip by flip, and it does not check which flips had an effect. After its first flip the checkers of ``chw_fv_modes_path`` stop until the next reset, as in the other fault tests. It makes no PERF flip, because the specification leaves the outcome of one open.

No top-level monitor checks that the copies of one output never share a register. The ``copies`` proof shows it for the array at N = 4, ``unit/array`` checks that the copies drain on disjoint chains, ``syn/check_copies.py`` checks the registers of the synthesized and routed netlists, and the DUAL and TRIPLE flips exercise it at the top level.

``mode_parity_escalate`` takes the low eight bits of each chain and skew register to hold the operand byte, as ``mode_skew_flush`` does, and it does not read which lane reported the parity error. It checks the failure through the replay, the fault records and the counters.

``ecc_double`` finds the scratchpad banks as RAM wrappers of 72 x 6,144 bits. If the scratchpad is built from wrappers of another shape, the test fails with a message saying that no bank was found.

The rounding rule is reached only on exact halves, so a quarter of the channels in random parameter tables use a power-of-two multiplier, and half of the residual headers use a multiplier and shift that halve the residual.
