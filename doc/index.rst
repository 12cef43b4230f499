=====================================
Geyserville-DSP receive subsystem
=====================================

.. toctree::
   :maxdepth: 1

   signal
   interface
   control
   frontend
   dispersion
   timing
   equalizer
   carrier
   framing
   demapper
   monitors
   common
   verification
   signoff
   design_review

1. Overview
===========

Geyserville-DSP is the receive DSP of a 200G coherent transceiver. It takes
dual-polarization ring 8QAM, with DP-QPSK as a fallback, at 42.67 GBd from
four 8-bit ADC lanes (XI, XQ, YI, YQ) at 85.33 GS/s, and delivers 6-bit LLRs
to the FEC decoder on an AXI4-Stream port. An APB4 port with one interrupt
line controls it. The whole block runs from one clock at 333.3 MHz with one
synchronous active-low reset, so there is no clock-domain crossing.

Every loop, window and table is sized for the worst link in the range below
and programmed at run time for the actual link.

=======================  ===================
Impairment               Range
=======================  ===================
Chromatic dispersion     plus or minus 60,000 ps/nm
DGD                      up to 40 ps
Frequency offset         plus or minus 3 GHz
Combined linewidth       up to 300 kHz
Clock offset             plus or minus 200 ppm
=======================  ===================

The datapath is one chain of units, each accepting a beat every cycle. Nothing
in it stalls. The only backpressure is TREADY at the output, absorbed by a
skid FIFO.

=========================  =======================================================
Unit                       Function
=========================  =======================================================
Front end                  lane skew, DC removal, IQ orthogonalization, AGC
Dispersion compensator     4,096-point overlap-save filter, coefficient generator
Timing recovery            Farrow interpolator, Gardner detector, elastic stage
MIMO filter                2x2 butterfly, 7 to 31 T/2-spaced taps
Equalizer adaptation       CMA, RDE and DD block updates, centering, singularity
Frequency estimator        fourth-power differential estimate, NCO, rotator
Carrier-phase estimator    two-stage hybrid estimator with parallel unwrapping
Frame sync                 header search, ambiguity removal, slip repair
Soft demapper              ring-aware max-log LLRs, output port
Monitors                   BER, SNR, noise variance, counters, snapshot
Control                    registers, parameter sets, sequencer, interrupts
=========================  =======================================================

2. Parameters and stream format
===============================

2.1 Build parameters
--------------------

The table lists the parameters that size the hardware. Regressions run at
P = 16 and one top-level test at the shipped P = 128.

=============  =======  ==========  ================================================
Parameter      Shipped  Regression  Meaning
=============  =======  ==========  ================================================
P              128      16          symbols per polarization per cycle
SLOTS          129      17          P + 1 symbol slots after timing recovery
NFFT           4096     4096        overlap-save block length in samples
NNEW           2048     2048        new samples per block
FFT_W          512      64          FFT points per cycle, 4P
FFT_T          8        64          cycles per block, NFFT / FFT_W
MAX_TAPS       31       31          MIMO taps per filter, T/2 spaced
MAX_WIN        64       64          longest carrier-phase window
ERR_SLOTS      8        4           error symbols per polarization per cycle
=============  =======  ==========  ================================================

A block is NNEW samples per polarization (1,024 symbols), or FFT_T cycles at
the input. Blocks are the unit of parameter commits and coefficient swaps.

2.2 Sideband
------------

Every beat between units carries the same sideband, valid or not, so that the
parameter-set tag drains through the chain even while no data flows.

==========  ===============  ===================================================
Field       Width            Meaning
==========  ===============  ===================================================
valid       1                beat holds real samples
blk_start   1                first beat of a block
set         1                parameter-set tag of the data in the beat
count       clog2(P + 2)     after timing recovery only, valid symbol slots
==========  ===============  ===================================================

After timing recovery a beat has SLOTS slots and count is P - 1, P or P + 1.
Valid symbols are packed into slots 0 to count - 1 in stream order, and slot 0
of a beat follows slot count - 1 of the previous beat.

2.3 Number formats
------------------

The table gives the number formats at unit boundaries.

===========================================  ================================
Point                                        Format
===========================================  ================================
ADC lanes                                    8-bit signed
Front end, dispersion compensator, MIMO in   10-bit signed I and Q
MIMO taps                                    14-bit signed I and Q
MIMO, rotator and CPE symbols                12-bit signed I and Q
LLR                                          6-bit signed, saturated
NCO phase and frequency                      32-bit, turns
===========================================  ================================
