Chindwin-NPU top-level test plan
================================

The top-level testbench drives ``chw_top`` through its ports only. A class-based environment writes jobs into a memory model, pushes them through the AXI4-Lite registers and compares what the block leaves in memory with a transaction-level reference model. The model is written from the interface specification alone. Because the scratchpad is internal, every compute result is checked by storing it to memory with a ``STORE`` descriptor, and the store covers a margin around the output so that neighbouring bytes are checked as well.

Environment
-----------

The testbench lives in ``dv/``. Its file list is ``dv/tb/tb.f`` with the top module ``tb``, and it runs in the simulator and in Verilator.

.. list-table::
   :header-rows: 1

   * - Component
     - File
     - Job
   * - Reference model
     - ``dv/model/chw_model_pkg.sv``
     - Scratchpad and memory images, 3-D strided ``LOAD`` and ``STORE``, convolution in INT8 and INT4, post-processing, pooling, output placement, descriptor validation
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
   * - RAM probe
     - ``dv/tb/chw_tb_ram_probe.sv``
     - The only file that names a design module. It binds into the RAM wrapper and plants double-bit errors.
   * - Tests
     - ``dv/tests/chw_tests_pkg.sv``
     - One class per test
   * - ONNX cases
     - ``dv/onnx/gen_cases.py``
     - Independent expected outputs from onnxruntime

The memory model checks every burst for INCR type, 32-byte size, 1 to 16 beats, 32-byte alignment, ID 0, no 4 KiB crossing, at most 32 reads and 8 writes outstanding, and WLAST on the last beat only. Concurrent assertions in ``tb`` check that a master request or an AXI4-Lite response is held until it is accepted, and the testbench checks that every ready and valid output, ``o_irq`` and both error outputs are low while reset is held.

The scoreboard compares, for every completion record, the job id, the status, the descriptor index and, for aborted jobs, the failing address. For a bus error the expected address is the start address of the first burst that the memory model answered with an error. After an aborted job the destinations of all its descriptors are undefined, as the specification states, and the memory comparison leaves them out until they are written again.

Running
-------

Every test is selected with ``+test=NAME``. The seed is the simulator's ``--seed`` or ``+seed=N``. ``+max_cycles=N`` sets the cycle watchdog (20,000,000 by default). A test prints its progress and ends with one line ``N passed, M failed``. Any failed check also raises ``$error``, so the run exits non-zero.

The ONNX cases are generated into ``build/dv/cases`` by ``dv/onnx/gen_cases.py`` before ``onnx_cases`` or ``onnx_model`` runs. ``+cases=DIR`` points the testbench elsewhere.

Tests
-----

.. list-table::
   :header-rows: 1

   * - Test
     - What it covers
   * - ``smoke``
     - One ``LOAD`` of input, weights and parameters in a single run, an INT8 3x3 convolution in PERF mode, one ``STORE``
   * - ``random_layers``
     - Random layers within the specification's limits: every kernel size, both strides, padding, INT8 and INT4, all output formats, pooling, residual add and clamps, with fast, default and slow memory timing
   * - ``random_xfer``
     - Random 3-D strided ``LOAD`` and ``STORE`` transfers at any alignment on both sides
   * - ``int4_odd``
     - INT4 operands with odd ``C_IN`` and ``C_OUT``, a non-zero pad nibble, INT4, INT8 and INT32 outputs
   * - ``cin_small``
     - ``C_IN`` of 1, 3 and 12 with 1x1, 3x3 and 7x7 stride-2 kernels
   * - ``kernel_sweep``
     - Square kernels 1x1 to 7x7 at stride 1 and 2, padding on each side alone and on all sides, and two rectangular kernels
   * - ``pool``
     - Max and average pooling, 2x2 and 3x3, stride 1 and 2
   * - ``residual``
     - Residual add with several zero points and scales, ReLU and ReLU6 bounds, and residual with pooling
   * - ``raw_int32``
     - INT32 outputs and a residual layer with K = 32 while a concurrent ``LOAD`` competes for the scratchpad banks
   * - ``perf_target``
     - The target layer (3x3, stride 1, 64 to 64 channels, 28x28 outputs, INT8) resident in the scratchpad. ``PERF_JOB_CYCLES`` of a job holding only the layer must be at most 33,205 cycles (85% of the 28,224 peak MAC cycles), and the testbench's own count from the first descriptor read to ``o_irq`` must agree within 16 cycles. Runs with four base alignments of inputs and weights and six pixel pitches from 64 to 648 bytes, and checks the outputs each time.
   * - ``err_desc_read``
     - SLVERR and DECERR on the read of the first and of a later descriptor of a job, then recovery with ``CTRL.RESUME``
   * - ``err_load``
     - SLVERR and DECERR on a read beat of a ``LOAD``
   * - ``err_store``
     - SLVERR and DECERR on the write response of a ``STORE``
   * - ``err_desc``
     - Each descriptor validation rule on its own, with status ``DESC_ERROR``, the index and the descriptor address
   * - ``err_range``
     - A ``LOAD``, a ``STORE`` and a layer output that run past the end of the scratchpad, with status ``RANGE_ERROR`` and a failing address at or above 0xC0000, then recovery
   * - ``queue_full``
     - A zero-count push and a push to a full queue: SLVERR, ``IRQ_STATUS.QUEUE_REFUSED``, ``o_irq``, ``CNT_QUEUE_REFUSED`` and its clear, then the eight queued jobs
   * - ``ecc_double``
     - A double-bit error in one weight row of every bank must abort the layer with ``POISON`` and a scratchpad address in that row, count in ``CNT_ECC_UNCORR`` and pulse ``o_err_uncorrectable``. The layer then runs again after a reload.
   * - ``reset_mid``
     - Reset alone at four points of a running job with the memory model reset alongside, an ``ID`` read in the first cycle after reset, empty queues, then a full job
   * - ``stop_idle``
     - ``CTRL.STOP`` during traffic, ``STATUS.IDLE`` with nothing outstanding and no new burst, then continuing, and a second time resetting and running a new job
   * - ``random_init``
     - A job after starting from a random register state (run with the simulator's two-state random start on ``chw_top``)
   * - ``modes``
     - The same results with ``MIN_MODE`` DUAL and TRIPLE, with ``MODE_FLOOR`` DUAL and TRIPLE, and with a radiation alert in mid-layer, the expected ``STATUS.EFF_MODE`` while busy, and no mismatch counted
   * - ``onnx_cases``
     - Layers from onnxruntime: ``ConvInteger`` outputs as raw INT32 must match exactly, ``QLinearConv`` outputs as INT8 within one LSB, INT4 data packed with ml-dtypes
   * - ``onnx_model``
     - The same cases on the reference model alone, which checks the model against onnxruntime without the design

Cover points
------------

The covergroups are in class ``chw_cov``.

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

Known limits
------------

The ``modes`` test checks results and ``STATUS.EFF_MODE`` in DUAL and TRIPLE, so it fails on a build without the mode state machine, the grouped feeder routing and the drain checker. It injects no fault, so compare, vote, replay and escalation are not checked by it. Fault injection into array registers, the alert latency measurement, layer replay, the depthwise engine, scrub and self-test have no test yet.

``ecc_double`` finds the scratchpad banks as RAM wrappers of 72 x 6,144 bits. If the scratchpad is built from wrappers of another shape, the test fails with a message saying that no bank was found.

The rounding rule is reached only on exact halves, so a quarter of the channels in random parameter tables use a power-of-two multiplier, and half of the residual headers use a multiplier and shift that halve the residual.
