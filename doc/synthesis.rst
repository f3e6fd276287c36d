.. ============================================================================
.. synthesis.rst : ASAP7 synthesis and timing results
.. ============================================================================

=================================
Whitebeam-GNSS Synthesis Results
=================================

1. Design
=========

The top level ``wb_gnss_top`` is synthesized for the ASAP7 PDK with the
stock OpenROAD flow and timed at the slow corner. Two builds are run: the
large build at 64 channels (``rtl/large.f``) and the same build at 32
channels (``rtl/large32.f``). The difference between the two gives the
flip-flop cost of one added channel, which must stay at or below 32 because
all other per-channel state is held in SRAM macros.

``make synth`` runs both builds side by side on at most four cores and takes
about 9 minutes. It writes every result under ``build/syn_large`` and
``build/syn_large32`` and prints the summary to ``build/syn_report.txt``.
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

The figures below were measured by ``make synth`` on the current RTL.

.. table:: Synthesis results at WC

   ================================ ========= ========= ===========
   Figure                           large     large32   Target
   ================================ ========= ========= ===========
   Cells                            122,643   110,179
   Flip-flops                       16,510    15,568
   Latches                          0         0         0
   Macro instances                  23        23
   Worst setup slack on ``clk``     +268 ps   +406 ps   0 ps or more
   Failing endpoints                0         0         0
   ================================ ========= ========= ===========

The flip-flops per added channel are (16,510 - 15,568) / 32 = 29.4, against
a limit of 32. Most of them are the channel status and position registers of
the scheduler (21.0), the selection tree (3.9) and the visible-half and ready
flags of the two result streams (4.0). The rest, about 0.5, are channel
index bits in the visit pipeline and the engine.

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

The five worst endpoint groups of the large build on ``clk`` are listed
below. Depth counts the cells between the launching register and the
capturing pin, buffers included.

.. table:: Worst paths, large build

   ======== ===== ======================================= =========================================
   Slack    Depth Startpoint                              Endpoint
   ======== ===== ======================================= =========================================
   +268 ps  27    u_sched.u_status.head_pos[13]           u_sched.u_status.worst_lag[6]
   +288 ps  27    u_sched.u_status.head_pos[16]           u_sched.u_select.g_level[2].nodes[1][92]
   +292 ps  31    u_sched.u_select.g_level[6].nodes[0][0] u_sched.u_regs.cfg_cap_q[145]
   +294 ps  31    u_sched.u_select.g_level[6].nodes[0][0] u_sched.u_regs.rate_cap_q[49]
   +319 ps  27    register without a source name          u_engine.u_accum.final_state.acc[46]
   ======== ===== ======================================= =========================================

The lag subtraction against the band head sets the worst path, through the
worst-lag register and through the first two compare levels of the selection
tree, which share its stage.

6. Not run
==========

The following has not been run, and the figures above say nothing about it:

- placement, clock tree, routing and hold timing (``make pnr``)
- the BC corner
- the small build, which ``make synth`` does not synthesize
- the loop assist, measurement and acquisition units, which are not in this
  release, so their banks are not part of the channel bank check
