.. ============================================================================
.. synthesis.rst : ASAP7 synthesis and timing results
.. ============================================================================

=================================
Whitebeam-GNSS Synthesis Results
=================================

1. Design
=========

The top level ``wb_gnss_top`` is synthesized for the ASAP7 PDK with the
stock OpenROAD flow and timed at the slow corner. Three builds are run: the
large build at 64 channels (``rtl/large.f``), the same build at 32 channels
(``rtl/large32.f``) and the small build (``rtl/small.f``). The difference
between the first two gives the
flip-flop cost of one added channel, which must stay at or below 32 because
all other per-channel state is held in SRAM macros.

``make synth`` runs the builds side by side on at most four cores and took
about 40 minutes on a loaded machine. It writes every result under
``build/syn_<build>`` and prints the summary to ``build/syn_report.txt``.
The target fails when a step cannot run, when a report cannot be parsed, or
when a target below is missed.

2. Flow settings
================

The flow is configured in ``syn/config.mk`` and ``syn/constraint.sdc``. The
settings that differ from the platform defaults are listed below.

.. table:: Flow settings

   ====================== ====================================================
   Setting                Value
   ====================== ====================================================
   Platform               asap7, RVT cells, NLDM libraries
   Frontend               slang (``SYNTH_HDL_FRONTEND``), define ``SYNTHESIS``
   Synthesis arguments    ``-noabc``, flat (``SYNTH_HIERARCHICAL = 0``)
   Adder map              none (``ADDER_MAP_FILE`` empty)
   Timing corner          WC (SS, 0.63 V, 100 C); BC listed for layout
   Macros                 fakeram7 and fakeregfile shapes of the RAM wrappers
   Core clock ``clk``     1,667 ps (600 MHz)
   ADC clock ``adc_clk``  22,222 ps (45 MHz)
   Port delays            max 500 ps, min 50 ps on core ports; max 5,000 ps,
                          min 500 ps on ADC ports
   ====================== ====================================================

The two clocks are declared asynchronous to each other, because they meet
only in the two-flop synchronizers and the Gray-coded pointers of the sample
FIFOs. No other timing exception is set.

Timing is measured by OpenSTA (``syn/sta.tcl``) on the netlist that Yosys
writes, with the WC libraries of the flow and the macro libraries. Clocks are
ideal, wires carry no load and input ports are driven ideally, so the slack
is an estimate ahead of placement.

3. Results
==========

The figures below were measured by ``make synth`` on the RTL with every unit
in place, before the power sum of the acquisition unit was widened to 64 bits
and before the measurement fixes of the record read slot and the ENABLE
refusal. Those later changes touch a few hundred cells and were not
synthesized again.

.. table:: Synthesis results at WC

   ================================ ========= ========= ========= ===========
   Figure                           large     large32   small     Target
   ================================ ========= ========= ========= ===========
   Cells                            226,878   212,460   180,935
   Flip-flops                       28,783    27,779    24,558
   Latches                          0         0         0         0
   Macro instances                  44        44        32
   Worst setup slack on ``clk``     -183 ps   -91 ps    -132 ps   0 ps or more
   Failing endpoints                497       237       191       0
   ================================ ========= ========= ========= ===========

The flip-flops per added channel are (28,783 - 27,779) / 32 = 31.4, against
a limit of 32. The measurement unit's pending flag adds one per channel to the
29.4 of the scheduler, the selection tree and the result flags.

The table below gives the cells and flip-flops of each unit of the large
build. A cell is counted in the unit of the register or macro it feeds, so
the cell figures are estimates.

.. table:: Cells and flip-flops per unit, large build

   ============== ======== ===========
   Unit           Cells    Flip-flops
   ============== ======== ===========
   ``u_sched``    69,006   8,290
   ``u_acq``      68,553   7,892
   ``u_engine``   51,742   8,472
   ``u_loop``     21,541   2,748
   ``u_meas``     7,759    262
   ``u_ingest``   2,947    639
   ``u_host``     2,904    184
   ``u_dump``     2,005    284
   ``u_code_ram`` 421      12
   ============== ======== ===========

4. Channel banks
================

Every per-channel bank must be built from 64-deep macros in both builds, so
that no bank turns into flip-flops when the channel count is reduced. The
report checks the banks below by the hierarchy of their RAM wrapper, and
every one maps to the same macros in the large and large32 builds.

.. table:: Per-channel banks

   ========================= ====================================== ====================
   Bank                      Hierarchy                              Macros
   ========================= ====================================== ====================
   config                    u_sched.u_banks.u_cfg.u_ram            1 x fakeram7_64x256
   rate                      u_sched.u_banks.u_rate.u_ram           3 x fakeram7_64x25
   dynamic                   u_sched.u_banks.u_dyn.u_ram            4 x fakeram7_64x256
   shadow                    u_sched.u_banks.u_shadow.u_ram         1 x fakeram7_64x256
   loop                      u_sched.u_banks.u_loop.u_ram           2 x fakeram7_64x256
   secondary                 u_sched.u_banks.u_sec.u_ram            1 x fakeram7_64x256
   results, tracking, half 0 u_dump.u_track.g_half[0].u_ram         2 x fakeram7_64x256
   results, tracking, half 1 u_dump.u_track.g_half[1].u_ram         2 x fakeram7_64x256
   results, data, half 0     u_dump.g_data.u_data.g_half[0].u_ram   1 x fakeram7_64x256
   results, data, half 1     u_dump.g_data.u_data.g_half[1].u_ram   1 x fakeram7_64x256
   ========================= ====================================== ====================

The other macros are shared by all channels: the code RAM
(``u_code_ram.u_ram``, 3 x fakeram7_2048x39) and one sample ring per band
(``u_ingest.g_ring[0]`` and ``g_ring[1]``, 1 x fakeregfile_128x64 each).

5. Critical paths
=================

The worst endpoint of each failing group of the large build on ``clk`` is
listed below, with the register that would cut it.

.. table:: Worst paths, large build

   ======== ===== ==================================== ====================================
   Slack    Depth From, to                             Cut
   ======== ===== ==================================== ====================================
   -183 ps  37    loop CORDIC step counter to ``x_q``  register the shifted operands one
                                                       step ahead, or give the divider its
                                                       own adder
   -181 ps  35    selection tree root to the           register the selected channel
                  channel register captures            before the capture
   -179 ps  --    acquisition sequencer to the         register the pass start decision
                  replica streams
   -178 ps  --    acquisition registers to the         register the configuration fan-out
                  mixer
   -178 ps  --    acquisition power accumulation       split the 38-bit noncoherent add
   -120 ps  --    code NCO to the measurement          move the latch adder one stage
                  candidates                           later
   ======== ===== ==================================== ====================================

``make synth`` lists every endpoint with under 250 ps of slack, as
``build/syn_report.txt`` shows, and fails while any path misses the clock.

6. Not run
==========

The following has not been run, and the figures above say nothing about it:

- placement, clock tree, routing and hold timing (``make pnr``)
- the BC corner
