=========================
4. Ports and registers
=========================

The block (``gsv_top``) has one clock, one synchronous active-low reset, four
ADC lanes in, an AXI4-Stream port out, an APB4 register port and one
interrupt line. Every port is synchronous to ``i_clk`` at 333.3 MHz. The
control unit (``gsv_ctrl``) owns the register port, the parameter sets, the
acquisition sequencer, loss-of-signal handling, the interrupt and the soft
datapath reset.

4.1 Top ports
=============

The table lists the ports of ``gsv_top``. Widths use SLOTS = P + 1 and
COUNT_W = clog2(P + 2).

===============  ====  ============================  ===========================================================
Port             Dir   Width                         Function
===============  ====  ============================  ===========================================================
i_clk            in    1                             clock, 333.3 MHz
i_rst_n          in    1                             reset, synchronous, active low
i_adc_valid      in    1                             the four lanes hold samples in this cycle
i_adc_xi         in    2P x 8                        X in-phase samples, signed, element 0 first in time
i_adc_xq         in    2P x 8                        X quadrature samples
i_adc_yi         in    2P x 8                        Y in-phase samples
i_adc_yq         in    2P x 8                        Y quadrature samples
i_psel           in    1                             APB4 select
i_penable        in    1                             APB4 enable
i_pwrite         in    1                             APB4 write
i_paddr          in    18                            APB4 byte address
i_pwdata         in    32                            APB4 write data
i_pstrb          in    4                             APB4 write byte strobes
i_pprot          in    3                             APB4 protection, ignored
o_prdata         out   32                            APB4 read data, zero unless a read completes without error
o_pready         out   1                             APB4 ready
o_pslverr        out   1                             APB4 error, valid with o_pready
o_tvalid         out   1                             AXI4-Stream valid
i_tready         in    1                             AXI4-Stream ready
o_tdata          out   40 SLOTS                      LLR slots (section 4.2)
o_tuser          out   SLOTS + 2 + COUNT_W           slot mask, flags and split (section 4.2)
o_tlast          out   1                             last data symbol of a superframe is in this beat
o_irq            out   1                             interrupt, level high, registered
===============  ====  ============================  ===========================================================

The ADC lanes carry 2P samples per lane in every cycle. Element 0 of each lane
is the oldest sample, and element 2P - 1 of one cycle is followed by element 0
of the next. All four lanes share ``i_adc_valid``. A cycle with
``i_adc_valid`` low is replaced by zeros in the front end, keeps the pipeline
timing and sets the ADC_GAP interrupt status.

4.2 Output beat
===============

Slot s of ``o_tdata`` is ``o_tdata[40 s +: 40]`` and holds
{4'b0, Y b2, Y b1, Y b0, X b2, X b1, X b0}, six bits each, b0 lowest. In
QPSK mode b2 is zero. Only data symbols are sent. The output port packs the
data symbols of successive beats into full beats of SLOTS slots in stream
order.

The table gives the fields of ``o_tuser``, lowest first.

============  ======================  ==========================================================================
Field         Bits                    Meaning
============  ======================  ==========================================================================
mask          SLOTS - 1 : 0           valid slots, all ones except in a beat flushed at a gap or a mode change
disc          SLOTS                   first beat after a gap (drop, LOS, soft reset, re-lock, or beats left empty by an ADC gap)
qpsk          SLOTS + 1               the beat was demapped in QPSK mode
split         SLOTS + 2 +: COUNT_W    with ``o_tlast``, index of the first slot of the next superframe
============  ======================  ==========================================================================

When no slot of a TLAST beat belongs to the next superframe, split equals the
number of valid slots. Every symbol of a beat was demapped in the mode that
qpsk gives. A mode change flushes the last beat of the old mode with the
symbols it holds and sets no disc flag. ``o_tvalid`` rises only after frame
lock. A beat once presented is held until ``i_tready`` is high, through LOS
and soft reset, because the output FIFO is outside the soft reset.

4.3 APB transfers
=================

The register port is APB4 with 32-bit data and an 18-bit byte address. Bits
1:0 of the address are ignored. Every transfer has a setup cycle and at least
one access cycle. The number of wait states (access cycles with ``o_pready``
low) is fixed by the window, whatever the outcome. The table lists the
windows.

===================  =====================  ===========  ===============================================
Window               Addresses              Wait states  Contents
===================  =====================  ===========  ===============================================
Registers            0x00000 to 0x007FF     1            registers of section 4.5, unmapped holes
Scan metric          0x00800 to 0x00FFF     3            512 scan metric words, read only
Unmapped             0x01000 to 0x0FFFF     1            PSLVERR
Snapshot             0x10000 to 0x1FFFF     4            16,384 snapshot words, read only
Unmapped             0x20000 to 0x3FFFF     1            PSLVERR
===================  =====================  ===========  ===============================================

A register write takes effect at the end of the first access cycle, so the new
value is visible in the cycle in which ``o_pready`` is high and to any later
transfer. A pulse field drives its unit for exactly one cycle, the last access
cycle of the write. Byte lanes whose ``i_pstrb`` bit is low keep their old
value, and this holds for pulse and write-1-to-clear fields too. ``i_pstrb``
is ignored on reads and ``i_pprot`` is ignored always.

The transfer ends with ``o_pslverr`` high and ``o_prdata`` zero in the cases
below. A write that ends with PSLVERR changes nothing.

* An address in an unmapped window or an unmapped word of the register window.
* A write to a read-only register, to the scan metric window or to the
  snapshot window.
* A write to a staging register (0x100 to 0x124) while PENDING is set.
* A scan metric or snapshot read that starts while the soft reset is active
  or that overlaps it.
* A snapshot read that the monitor refuses (snapshot capture in progress), or
  that it does not acknowledge two cycles after the request.

Scan metric word n (n = 0 to 511) is at 0x00800 + 4n. The read address goes to
the dispersion compensator in the second access cycle, and its data is
registered in the third. Snapshot word w (w = 0 to 16,383) is at 0x10000 + 4w.
A one-cycle request with the word index goes to the monitors in the second
access cycle, and the acknowledge, data and refusal are taken exactly two
cycles later. A snapshot word holds {Y im, Y re, X im, X re}, the top 8 bits
of each 12-bit component, X re lowest. A snapshot read is refused while a
capture is running in the request cycle or the cycle after.

A read of the scan window while a scan runs completes without error and
returns undefined data. The metric is valid from SCAN_DONE until the next scan
starts.

While ``i_rst_n`` is low ``o_pready`` is low and no transfer is accepted. A
transfer in progress when ``i_rst_n`` falls is abandoned without a response,
and the master must end it too. A transfer may start in the first cycle after
``i_rst_n`` or the soft reset ends. During the soft reset every register stays accessible.

4.4 Register conventions
========================

Offsets in the tables are byte offsets from the start of the register window.
The access types are defined below.

======  ===========================================================================
Access  Meaning
======  ===========================================================================
RW      read and write
RO      read only, a write ends with PSLVERR
W1P     write 1 for a one-cycle pulse, reads 0
W1C     sticky status, write 1 to clear, a new event in the same cycle wins
======  ===========================================================================

Bits not listed read 0 and ignore writes. The column Sh marks shadowed fields,
which reach the datapath only through a commit (section 4.6). Every other
writable field acts at once.

4.5 Register map
================

4.5.1 Identification and commit
-------------------------------

The table lists the identification, commit and interrupt registers.

======  ============  ============  =======  ======  ===========  ===  ==========================================
Offset  Register      Field         Bits     Access  Reset        Sh   Meaning
======  ============  ============  =======  ======  ===========  ===  ==========================================
0x000   ID            ID            31:0     RO      0x47535644   no   block identifier
0x004   VERSION       MAJOR         15:8     RO      0x01         no   register map version
0x004   VERSION       MINOR         7:0      RO      0x01         no
0x008   CONFIG        P             15:0     RO      P            no   symbols per polarization per cycle
0x008   CONFIG        FFT_T         23:16    RO      4096/(4P)    no   cycles per block
0x010   CTRL          SOFT_RST      0        RW      0            no   1 holds the datapath in reset
0x010   CTRL          DISP_SEL      1        RW      0            no   commit dispersion: 0 scanned, 1 staged
0x014   PSET_CMD      COMMIT        0        W1P     0            no   request a commit of the staging set
0x018   PSET_STATUS   PENDING       0        RO      0            no   software commit requested, not taken
0x018   PSET_STATUS   SEQ_PENDING   1        RO      0            no   sequencer commit requested, not taken
0x018   PSET_STATUS   GEN_BUSY      2        RO      0            no   coefficient generation running
0x018   PSET_STATUS   GEN_READY     3        RO      0            no   coefficients ready for the pending commit
0x018   PSET_STATUS   IN_FLIGHT     4        RO      0            no   commit taken and not yet complete (4.6.2)
0x018   PSET_STATUS   TAG           5        RO      0            no   set tag given to input beats
0x018   PSET_STATUS   TAIL_TAG      6        RO      0            no   set tag leaving the demapper
0x018   PSET_STATUS   RAMP          7        RO      0            no   dispersion ramp in progress (4.6.3)
0x01C   SCAN_DISP     DISP          17:0     RO      0            no   scanned dispersion, ps/nm, signed
0x01C   SCAN_DISP     VALID         31       RO      0            no   a scan has completed
0x020   IRQ_STATUS    (sources)     14:0     W1C     0            no   interrupt status (section 4.8)
0x024   IRQ_ENABLE    (sources)     14:0     RW      0            no   interrupt enable, same bits
======  ============  ============  =======  ======  ===========  ===  ==========================================

Bits 30:18 of SCAN_DISP read as copies of DISP bit 17.

4.5.2 Sequencer and loss of signal
----------------------------------

The table lists the sequencer and LOS registers. Their use is specified in the
section on acquisition control. Timeouts and counts are in blocks, and a
timeout of 0 disables it.

======  ============  ============  =======  ======  ===========  ===  ==========================================
Offset  Register      Field         Bits     Access  Reset        Sh   Meaning
======  ============  ============  =======  ======  ===========  ===  ==========================================
0x030   SEQ_CTRL      EN            0        RW      0            no   run the sequencer, 0 holds it in IDLE
0x030   SEQ_CTRL      HOLD          1        RW      0            no   stop automatic progression and timeouts
0x030   SEQ_CTRL      SKIP_SCAN     2        RW      0            no   start at TIMING with the active dispersion
0x030   SEQ_CTRL      FORCE         3        W1P     0            no   move to FORCE_STATE
0x030   SEQ_CTRL      FORCE_STATE   7:4      RW      0            no   target state of FORCE (section 4.7)
0x034   SEQ_STATUS    STATE         3:0      RO      0            no   sequencer state (section 4.7)
0x034   SEQ_STATUS    LOS           4        RO      0            no   loss of signal detected
0x034   SEQ_STATUS    STAGE_MET     5        RO      0            no   lock criterion of the stage met, held until a stage is entered
0x034   SEQ_STATUS    RETRIES       15:8     RO      0            no   restarts from SCAN, saturating
0x034   SEQ_STATUS    STAGE_BLOCKS  31:16    RO      0            no   blocks since the stage was entered
0x038   SEQ_TIMEOUT0  SCAN          7:0      RW      128          no   SCAN timeout
0x038   SEQ_TIMEOUT0  TIMING        15:8     RW      40           no   TIMING timeout
0x038   SEQ_TIMEOUT0  CMA           23:16    RW      128          no   CMA timeout
0x038   SEQ_TIMEOUT0  FREQ          31:24    RW      48           no   FREQ timeout
0x03C   SEQ_TIMEOUT1  PHASE         7:0      RW      16           no   PHASE timeout
0x03C   SEQ_TIMEOUT1  FRAME         15:8     RW      64           no   FRAME timeout
0x03C   SEQ_TIMEOUT1  DD            23:16    RW      80           no   DD timeout
0x040   SEQ_ACQ       CMA_BLOCKS    7:0      RW      32           no   blocks of CMA before RDE
0x040   SEQ_ACQ       PHASE_BLOCKS  15:8     RW      4            no   blocks of stable radii for PHASE
0x044   SEQ_THRESH    RDE_THRESH    15:0     RW      0x2000       no   highest error power counted in RDE
0x044   SEQ_THRESH    DD_THRESH     31:16    RW      0x2000       no   highest error power of either output counted in DD
0x048   SEQ_FREQ_TOL  FREQ_TOL      23:0     RW      0x400000     no   mean frequency residual that ends FREQ, NCO units
0x04C   SCAN_STEP     STEP          15:0     RW      274          no   ps/nm per scan candidate, signed
0x050   LOS_CFG       POWER_THRESH  15:0     RW      0x0040       no   pre-AGC power below which a block is low
0x050   LOS_CFG       BLOCKS        23:16    RW      4            no   low blocks that declare LOS, 0 disables
0x054   SEQ_CRIT      RDE_UPDATES   7:0      RW      8            no   updates in a row that end CMA in RDE, 0 counts as 1
0x054   SEQ_CRIT      DD_UPDATES    15:8     RW      8            no   updates in a row that end DD, 0 counts as 1
0x054   SEQ_CRIT      FREQ_BLOCKS   23:16    RW      4            no   blocks per FREQ residual window, 0 counts as 1
0x058   CD_RAMP       STEP          15:0     RW      10           no   largest dispersion step in DD, ps/nm, 0 takes a change at once
0x058   CD_RAMP       BLOCKS        23:16    RW      16           no   blocks from one ramp step to the next
======  ============  ============  =======  ======  ===========  ===  ==========================================

4.5.3 Parameter set
-------------------

The staging copy is at 0x100 and the active copy at 0x200, with the same
layout. Staging is RW and shadowed. The active copy is RO and reads the bank
selected by PSET_STATUS.TAG, which is the set given to beats now entering the
front end. The table lists the staging words with the offset from 0x100.

======  ============  ============  =======  ======  ===========  ===  ==========================================
Offset  Register      Field         Bits     Access  Reset        Sh   Meaning
======  ============  ============  =======  ======  ===========  ===  ==========================================
0x00    PS_MODE       QPSK          0        RW      0            yes  1 QPSK, 0 ring 8QAM
0x00    PS_MODE       LLR_SHIFT     10:8     RW      0            yes  LLR output scale
0x04    PS_DISP       DISP          17:0     RW      0            yes  dispersion, ps/nm, signed
0x08    PS_CD_SCALE   CD_SCALE      15:0     RW      0x0778       yes  phase per ps/nm and bin squared
0x0C    PS_SKEW_X     XI            8:0      RW      0            yes  lane skew, 1/64 sample, signed
0x0C    PS_SKEW_X     XQ            24:16    RW      0            yes
0x10    PS_SKEW_Y     YI            8:0      RW      0            yes
0x10    PS_SKEW_Y     YQ            24:16    RW      0            yes
0x14    PS_FE         DC_SHIFT      3:0      RW      10           yes  DC time constant 2^-k
0x14    PS_FE         AGC_TARGET    31:16    RW      0x2000       yes  AGC power target
0x18    PS_MIMO       NUM_TAPS      4:0      RW      15           yes  MIMO taps, odd, 7 to 31
0x1C    PS_CPE        CPE_WIN       6:0      RW      64           yes  stage 1 window, 8 to 64
0x1C    PS_CPE        CPE_WIN2      14:8     RW      32           yes  stage 2 window, 8 to 64
0x1C    PS_CPE        CPE_JOINT     16       RW      1            yes  one phase for both polarizations
0x1C    PS_CPE        WEIGHT_IN     23:20    RW      2            yes  stage 1 inner-ring weight
0x1C    PS_CPE        WEIGHT_OUT    27:24    RW      8            yes  stage 1 outer-ring weight
0x20    PS_RING       RING_RATIO    7:0      RW      0xAF         yes  ring ratio, 6 fraction bits
0x20    PS_RING       RING_MIN      15:8     RW      0x50         yes  collapse ratio, 6 fraction bits
0x24    PS_FRAME      PILOT_N       8:0      RW      64           yes  pilot interval N, 32 to 256
0x24    PS_FRAME      FRAME_K       22:16    RW      32           yes  pilot intervals K, 8 to 64
======  ============  ============  =======  ======  ===========  ===  ==========================================

Bits 31:18 of PS_DISP read as copies of bit 17, in both copies. The CD_SCALE
reset value (0x0778) is the phase in units of 2^-40 turn for 1550 nm at
85.33 GS/s. Ranges are not checked by the hardware.

4.5.4 Unit controls
-------------------

These controls are not shadowed, and each unit takes them at its own next
block or update boundary. A field marked in the column Seq is driven by the
sequencer instead of the register while SEQ_CTRL.EN is 1. Hold fields are
ORed with the LOS hold, and pulse fields with the sequencer pulses. The table
lists them.

======  ============  ==============  =======  ======  =======  ===  ==========================================
Offset  Register      Field           Bits     Access  Reset    Seq  Meaning
======  ============  ==============  =======  ======  =======  ===  ==========================================
0x300   FE_CTRL       HOLD            0        RW      0        or   freeze DC, GSOP and AGC loops
0x300   FE_CTRL       DC_EN           1        RW      1        no
0x300   FE_CTRL       GSOP_EN         2        RW      1        no
0x300   FE_CTRL       AGC_EN          3        RW      1        no
0x300   FE_CTRL       GSOP_SHIFT      11:8     RW      8        no   GSOP step 2^-k
0x300   FE_CTRL       AGC_SHIFT       15:12    RW      8        no   AGC step 2^-k
0x304   CDC_CTRL      SCAN_EN         0        RW      0        yes  scan mode, output invalid
0x304   CDC_CTRL      SCAN_BLOCKS     15:8     RW      16       no   blocks accumulated per scan
0x308   TR_CTRL       HOLD            0        RW      0        or   freeze the loop
0x308   TR_CTRL       LOOP_EN         1        RW      0        yes  close the PI loop
0x308   TR_CTRL       FREQ_EST        2        W1P     0        or   measure clock frequency and preload, restarts a measurement in progress
0x308   TR_CTRL       KP_SHIFT        7:4      RW      6        no   proportional gain 2^-k, 0 acts as 1
0x308   TR_CTRL       KI_SHIFT        11:8     RW      12       no   integral gain 2^-k
0x308   TR_CTRL       FREQ_BLOCKS     23:16    RW      4        no   blocks in the frequency measurement
0x308   TR_CTRL       TED_GAIN        31:24    RW      0x40     no   quadrature weight of the detector, n / 256
0x30C   ADAPT_CTRL    MODE            1:0      RW      0        yes  0 off, 1 CMA, 2 RDE, 3 DD
0x30C   ADAPT_CTRL    HOLD            2        RW      0        or   freeze taps
0x30C   ADAPT_CTRL    CENTER_EN       3        RW      1        no
0x30C   ADAPT_CTRL    SING_EN         4        RW      1        no
0x30C   ADAPT_CTRL    REINIT          5        W1P     0        no   load the start taps
0x30C   ADAPT_CTRL    SING_SHIFT      15:12    RW      4        no   singularity threshold 2^-k
0x30C   ADAPT_CTRL    ACC_BEATS       23:16    RW      8        no   beats per block update
0x310   FOE_CTRL      EN              0        RW      0        yes
0x310   FOE_CTRL      HOLD            1        RW      0        or   freeze the NCO frequency
0x310   FOE_CTRL      FIRST           2        W1P     0        or   next update at gain 1, gear restarts
0x310   FOE_CTRL      SHIFT           7:4      RW      6        no   tracking gain 2^-k, last gear
0x310   FOE_CTRL      LENGTH          15:8     RW      64       no   estimate length in units of 16 symbols
0x314   CPE_CTRL      EN              0        RW      0        yes
0x314   CPE_CTRL      HOLD            1        RW      0        or   freeze the ring tracker
0x314   CPE_CTRL      TRACKER_EN      2        RW      0        yes
0x314   CPE_CTRL      RECOVER_BLOCKS  15:8     RW      8        no   blocks above the minimum to leave collapse
0x318   FS_CTRL       EN              0        RW      0        yes
0x318   FS_CTRL       REPAIR_EN       1        RW      1        no
0x318   FS_CTRL       MISS_MAX        7:4      RW      3        no   missed headers before lock is dropped
0x318   FS_CTRL       HDR_THRESH      14:8     RW      48       no   correlation peak threshold
0x31C   OUT_CTRL      EN              0        RW      0        yes  write beats to the output FIFO
0x31C   OUT_CTRL      FIFO_DEPTH      7:4      RW      8        no   FIFO depth, beats
0x320   MON_CTRL      LATCH           0        W1P     0        no   latch every monitor counter together
0x320   MON_CTRL      SNAP_ARM        1        W1P     0        no   arm a snapshot capture
0x320   MON_CTRL      SNAP_POINT      2        RW      0        no   0 MIMO output, 1 CPE output
0x320   MON_CTRL      SNAP_DECIM      15:8     RW      0        no   beats skipped between captures
0x328   ADAPT_STEP    CMA_STEP        3:0      RW      7 or 8   no   CMA tap step 2^-(k + 8 + B + n - f)
0x328   ADAPT_STEP    RDE_STEP        7:4      RW      8        no   RDE tap step, as CMA_STEP
0x328   ADAPT_STEP    DD_STEP         11:8     RW      10       no   DD tap step, as CMA_STEP
0x328   ADAPT_STEP    GEAR            13:12    RW      0        no   step 2^GEAR larger after a mode entry
0x328   ADAPT_STEP    GEAR_UPDATES    23:16    RW      16       no   updates before each gear shift
0x328   ADAPT_STEP    LEAK_SHIFT      28:24    RW      18       no   tap leakage 2^-k per update, 0 off
======  ============  ==============  =======  ======  =======  ===  ==========================================

The register reads back what software wrote, not the value driven by the
sequencer.

CMA_STEP resets to 7 at P = 16 and to 8 at P = 128, and the register table
of the testbench holds the P = 16 value. In the ADAPT_STEP steps, B is 1 at
both sizes (floor of half of log2 of the error slots per beat, 4 at P = 16
and 8 at P = 128). The CMA and RDE steps are halved once for every doubling
of the input power from RMS 200 (n of 0 to 3, Equalizer, section 9.12.2), so
n is 0 at the reset AGC target. At P = 128 the CMA step is doubled (f = 1) in
QPSK and at RING_RATIO codes up to 100, where the rings lie close enough
together for CMA to take it. f is 0 at other ratios and at P = 16, where the
four error slots of a beat give CMA that speed already.

4.5.5 Unit status
-----------------

The status registers are read only. The table lists them. Fields marked live
follow the unit, and the others are captured on the unit's pulse.

======  ============  ============  =======  ======  =======  ==========================================
Offset  Register      Field         Bits     Access  Reset    Meaning
======  ============  ============  =======  ======  =======  ==========================================
0x400   FE_POWER      POWER_X       15:0     RO      0        pre-AGC power, captured on power_valid
0x400   FE_POWER      POWER_Y       31:16    RO      0        pre-AGC power, captured on power_valid
0x404   FE_GAIN       AGC_GAIN_X    15:0     RO      live
0x404   FE_GAIN       AGC_GAIN_Y    31:16    RO      live
0x408   CDC_STATUS    GEN_BUSY      0        RO      live     coefficient generator running
0x408   CDC_STATUS    SCAN_PEAK     24:16    RO      0        peak candidate, captured on scan_done
0x40C   CDC_METRIC    METRIC        31:0     RO      0        peak metric, captured on scan_done
0x410   TR_STATUS     LOCKED        0        RO      live
0x410   TR_STATUS     FILL          15:8     RO      live     elastic fill, 0 to 4 samples
0x414   TR_DELTA      DELTA         31:0     RO      live     loop frequency, sign extended from 24 bits
0x418   ADAPT_STATUS  OFFSET        3:0      RO      live     window offset c, signed
0x418   ADAPT_STATUS  CENTER_LIMIT  4        RO      live
0x418   ADAPT_STATUS  UNEVEN        5        RO      0        in DD, one output over 3 dB worse than the other, captured on update
0x418   ADAPT_STATUS  ERROR_POWER   31:16    RO      0        normalized error power, captured on update
0x41C   FOE_FREQ      FREQ          31:0     RO      live     NCO frequency word
0x420   CPE_STATUS    RADII_VALID   0        RO      live
0x420   CPE_STATUS    COLLAPSE      1        RO      live
0x420   CPE_STATUS    THRESH        27:16    RO      live     ring threshold
0x424   CPE_RADII     RADIUS_IN     11:0     RO      live
0x424   CPE_RADII     RADIUS_OUT    27:16    RO      live
0x428   FS_STATUS     LOCKED        0        RO      live
0x428   FS_STATUS     SWAP          1        RO      live
0x428   FS_STATUS     QUADRANT_X    5:4      RO      live
0x428   FS_STATUS     QUADRANT_Y    7:6      RO      live
======  ============  ============  =======  ======  =======  ==========================================

ERROR_POWER measures the error of the current adaptation mode only, relative
to the mean symbol power P at the fixed ring levels, with 65,536 standing for
a ratio of 1 (saturated at 65,535). P is (Ri^2 + Ro^2) / 2 with the RDE radii
Ri and Ro of the equalizer section, so P = 1024^2 in QPSK. Each sample is
taken from error slot 0 of a beat whose error enters the gradient, for each
polarization, as

.. code-block:: text

   CMA, RDE   (R^2 - |y|^2)^2 / (2 P^2)     R = 1024 (CMA) or the ring radius (RDE)
   DD         |d|^2 / P                     d the decision error from the CPE

and each polarization keeps the mean of its last 16 samples. In CMA and RDE
the field holds the mean of the two polarizations, and in DD the larger of the
two. UNEVEN is set in DD while the larger is above twice the smaller and
above 256. A converged RDE or DD loop reads about 65,536 / SNR whatever the
modulation or ring ratio. The field is taken at every
update pulse, and the first sample after a mode change or REINIT fills the
whole window. The field reads 65,535 instead while the output coupling check
of the equalizer section finds the two outputs coupled. That check starts
coupled after reset, a mode change or REINIT and is decided once per window
of 512 samples (512 beats at P = 16, 64 at P = 128), so RDE_THRESH and
DD_THRESH are met no earlier than one window after their mode starts. The
arithmetic is given in the equalizer section.

4.5.6 Monitor counters
----------------------

A write of MON_CTRL.LATCH copies every counter of the monitors and MON_NOISE
into the registers below in one cycle, the cycle after the LATCH pulse, so the set is
coherent whether the monitors present running or latched counters. Counters
wrap. N0 is the mean of abs(z - s) squared, in squared LSB of the 12-bit
symbols, over the pilots after frame lock and over a blind window before it,
as section 13.4 defines it. A read that
starts after the LATCH write has completed returns the copied set. The table lists
them. All are RO and reset to 0, except MON_SNAP, which is live.

======  ============  ============  =======  ==========================================
Offset  Register      Field         Bits     Meaning
======  ============  ============  =======  ==========================================
0x500   MON_BER_ERR   ERRORS        31:0     pilot bit errors
0x504   MON_BER_BITS  BITS          31:0     pilot bits compared
0x508   MON_EVM_SUM   SUM           31:0     EVM sum, units of 256 LSB squared
0x50C   MON_EVM_CNT   COUNT         31:0     EVM symbols
0x510   MON_NOISE     NOISE_VAR     15:0     noise variance N0 / 4, saturated
0x510   MON_NOISE     INV_VAR       31:16    round(2^24 / N0), saturated
0x514   MON_EVENTS    SLIPS         15:0     cycle slips repaired
0x514   MON_EVENTS    SING          31:16    singularity events
0x518   MON_HDR_LOSS  HDR_LOSS      15:0     header losses
0x51C   MON_DROPS     DROPS         31:0     output beats dropped
0x520   MON_SNAP      SNAP_BUSY     0        snapshot capture in progress, live
0x524   MON_SLIPS     DETECTED      15:0     cycle slips detected
0x524   MON_SLIPS     UNREPAIRED    31:16    pilot intervals whose net flagged phase step no change of the applied quadrant cancels (frame-sync datasheet, section 11.6)
0x528   MON_STEPS     STEPS         15:0     CPE phase steps flagged
======  ============  ============  =======  ==========================================

4.5.7 Monitor estimates
-----------------------

The estimate registers are RO and live. Each changes only in the cycle after
a block start at the frame-sync output, and all read 0 after a reset until the
first estimates are published, a few blocks later. Signed fields are two's
complement, and a 16-bit signed field is sign extended to 32 bits. Section
13.6 defines each estimate and gives its accuracy. The table lists them.

======  ============  ============  =======  ==========================================
Offset  Register      Field         Bits     Meaning
======  ============  ============  =======  ==========================================
0x52C   MON_FREQ      FREQ          31:0     frequency offset from the NCO word, kHz, signed
0x530   MON_SNR       SNR           31:0     Es / N0, 1/256 dB, signed
0x534   MON_DGD       DGD           15:0     DGD from the MIMO taps, 0.01 ps
0x534   MON_DGD       VALID         31       the last tap analysis had a non-singular response
0x538   MON_CD        RESIDUAL      31:0     residual dispersion from the MIMO taps, ps/nm, signed
0x53C   MON_CD_TOTAL  DISP          31:0     dispersion of the active set plus RESIDUAL, ps/nm, signed
======  ============  ============  =======  ==========================================

4.6 Parameter sets and commit
=============================

Shadowed parameters live in two banks. Every beat carries a one-bit set tag,
and each unit reads its parameters from the bank that the tag of the beat it
is processing selects, so every unit switches on the same data. Control gives
the tag to beats at the front-end input and sees it again at the demapper
output (TAIL_TAG).

A block is FFT_T cycles at the front-end input (64 cycles at P = 16, 8 at
P = 128). Control owns the block counter. The first block starts in the first
cycle in which the datapath is out of reset, which is the second cycle with
``i_rst_n`` high, or the cycle after the write that clears SOFT_RST completes.
Block starts follow every FFT_T cycles. The front end takes the ADC ports in
the cycle they are presented, so these are also the block starts at the ports.

A commit runs in these steps:

1. Software writes the staging registers and then PSET_CMD.COMMIT. PENDING is
   set from the cycle after the write completes, and from then on every
   staging write ends with PSLVERR until the commit is taken.
2. When no commit is in flight and no generation is running, control starts
   the coefficient generator on the inactive bank (the bank not selected by
   TAG) with the dispersion and CD_SCALE of the request. GEN_BUSY is set until
   the generator reports done, and GEN_READY then.
3. At the last cycle of a block, with GEN_READY set, no commit in flight and
   SOFT_RST clear, the commit is taken. The request is copied into the inactive bank and TAG
   flips, so that the first beat of the next block carries the new tag.
   PENDING clears and IN_FLIGHT sets. A ramp step keeps PENDING set
   (section 4.6.3).
4. In flight, control watches the tag of beats at the compensator output and
   at the demapper output. In the cycle after the commit completes
   (section 4.6.2), IN_FLIGHT is clear and IRQ_STATUS.COMMIT_DONE is set.

The dispersion of a software commit is the staged PS_DISP when CTRL.DISP_SEL
is 1, or when no scan has completed. Otherwise it is the scanned dispersion
(SCAN_DISP), and the staged value is kept in staging but not used. The choice
is made when generation starts, and for a ramp it is kept from the take of
its first step. The scanned value is (2k + 1) times
SCAN_STEP divided by 2, rounded toward minus infinity, with k the peak
candidate read as a 9-bit two's complement number, saturated to 18 bits.

A sequencer commit carries the active set with only the dispersion replaced by
the scanned value. It uses the same steps, with SEQ_PENDING in place of
PENDING, and it never touches staging. A software request is served first
when both are waiting.

4.6.1 Requests that meet
------------------------

The table gives the outcome wherever two requests meet on one resource.

=======================================================  ===========================================================
Case                                                     Outcome
=======================================================  ===========================================================
COMMIT while a commit is in flight                       stays pending, taken after IN_FLIGHT clears
COMMIT while PENDING is set, or as the commit is taken   accepted, no effect, one commit follows
Staging write while PENDING                              PSLVERR, staging unchanged
Staging write while only SEQ_PENDING                     accepted
Coefficient generation against a bank in use             never started while IN_FLIGHT, so the bank is idle
Generation done in the last cycle of a block             taken at the end of the following block
Commit ready at a block end in which SOFT_RST is set     not taken, generation restarts after the reset
COMMIT during a ramp                                     accepted, no effect, the ramp goes on to its target
Staging write during a ramp                              PSLVERR, staging unchanged (PENDING is set)
SOFT_RST in mid-ramp                                     ramp kept, the next step is generated after the reset (4.6.3)
LOS in mid-ramp                                          taps held, so the rest of the change is taken in one step
Adaptation leaving DD in mid-ramp                        the rest of the change is taken in one step
Software and sequencer request waiting together          software first, the sequencer request waits
Snapshot read during snapshot capture                    PSLVERR from the monitor, read data zero
Scan or snapshot read during soft reset                  PSLVERR, no request is sent
Adaptation tap swap against the MIMO filter              taps change only between beats
Output FIFO full                                         beat dropped, DROP status, counter, disc flag on next beat
Two interrupt events in one cycle                        both latched
Write 1 to clear and a new event of that bit together    the event wins, the bit stays set
=======================================================  ===========================================================

4.6.2 Drain detection
---------------------

A commit completes at the first of the events below that follows the take,
where the new tag is the tag that the take gave to input beats. The table
gives the events, the commits they apply to, and when the next commit can be
taken.

=======================================================  ==========================================================================  ===============================================
Event                                                    Applies to                                                                  Next take
=======================================================  ==========================================================================  ===============================================
Valid beat with the new tag at the demapper output       every commit                                                                allowed
Block start with the new tag at the compensator output   every commit, while no valid beat has left the compensator since the reset  allowed
Valid beat with the new tag at the compensator output    sequencer commits                                                           after the first event
=======================================================  ==========================================================================  ===============================================

The reset in the second row is ``i_rst_n`` or SOFT_RST.

Only valid beats count at the demapper output. The tag of an invalid beat
there says nothing about the data in flight, because after a soft reset the
tag registers of the datapath hold their reset value (0), a unit can keep
shifting tags through a soft reset, and a unit that waits for input holds the
tag of its last valid beat. Valid beats leave every unit in the order they
entered, so every valid beat of the old set has left the datapath when the
first valid beat with the new tag reaches the demapper output.

The front end and the compensator carry the sideband of every beat, valid or
not, through delay lines that the reset clears, so their block starts can be
trusted on invalid beats. While no valid beat has left the compensator since
the reset, no unit after it holds data, and the commit is complete once its
first block leaves the compensator. This covers the commit made after reset
while the scan marks the compensator output invalid, and a commit made before
the ADC stream starts.

A sequencer commit changes only the dispersion, which is used only in the
compensator, so it completes when the first valid beat with the new tag
leaves the compensator. Units after the compensator still hold valid beats
of the old set, so a following commit is taken only after a valid beat with
the new tag has left the demapper. Its coefficients can be generated before
that, because no block in the compensator reads the old coefficient bank.

Generation waits for IN_FLIGHT to clear, and a take waits for the tail as
the table gives, so a bank is never written while valid beats use it.

A commit stays in flight while the ADC stream is stopped after data has
passed the compensator, and completes once data flows again. It is not
completed on a timeout, because valid beats of the old set can be held in
units that wait for input (timing recovery), and a later commit would then
rewrite the bank that they still use. Software that must commit while the
stream is stopped sets and clears SOFT_RST first. The soft reset clears
IN_FLIGHT and empties the datapath, and the commit made after it completes
when its first block leaves the compensator, without any valid beat.

4.6.3 Dispersion ramp
---------------------

A software commit made while the adaptation runs in DD (MODE 3, as driven by
the sequencer or by ADAPT_CTRL, with HOLD clear) moves the dispersion in
steps of at most CD_RAMP.STEP, because a large change taken at once leaves
the equalizer too much interference for DD to recover. Each step is a commit
of its own through steps 2 to 4 of section 4.6 and follows their rules. The
step moves the active dispersion toward the target by STEP, and the last
step takes the rest. The other fields of the staged set take effect with the
first step. PENDING stays set and RAMP is set from the take of the first
step until the take of the last, and only the last step raises COMMIT_DONE.
The sequencer commit after the scan is never ramped.

Whether a step is needed is decided when its generation starts. A commit
whose target is within STEP of the active dispersion, a STEP of 0, and any
commit made while the adaptation is not in DD or is held are taken in one
step as before. The target is fixed when the first step is taken. The
next step is generated once the previous step has completed and BLOCKS block
starts have passed since its take, so with BLOCKS at 0 the steps follow each
other as fast as the commit path allows. When the adaptation leaves DD in
mid-ramp, the rest of the change is therefore taken in one step. LOS holds
the taps while the sequencer runs, with the same result. SOFT_RST stops a step that is being
generated and ends one in flight, as for any commit, and keeps the ramp. The
sequencer restarts from IDLE after it, so with SEQ_CTRL.EN set the rest of
the change is taken in one step, while with the adaptation in DD by its own
register the ramp goes on from the active dispersion.

4.7 Sequencer states
====================

The table lists the values of SEQ_STATUS.STATE and SEQ_CTRL.FORCE_STATE. A
FORCE with a value above 9 is ignored.

=====  ========  =====  ========
Value  State     Value  State
=====  ========  =====  ========
0      IDLE      5      PHASE
1      SCAN      6      FRAME
2      TIMING    7      DD
3      CMA       8      LOCKED
4      FREQ      9      LOS
=====  ========  =====  ========

4.8 Interrupts
==============

Every interrupt source sets a sticky bit of IRQ_STATUS. A bit clears when
software writes 1 to it, unless a new event of the same source arrives in the
first access cycle of that write, which is the cycle in which the write takes
effect. An event in the setup cycle is cleared by the write. IRQ_ENABLE masks the sources, and ``o_irq`` is the OR of the
enabled status bits. It is a register that is high in every cycle in which an
enabled status bit is set, so it follows an event, a clear or an enable write
in the same cycle as IRQ_STATUS. An event reaches IRQ_STATUS in the cycle
after its pulse. The table lists the sources.

===  =============  ==============================================================
Bit  Name           Event
===  =============  ==============================================================
0    COMMIT_DONE    a commit completed and left IN_FLIGHT
1    SEQ_LOCKED     the sequencer entered LOCKED
2    SEQ_RETRY      the sequencer restarted after a timeout or an elastic error
3    LOS_ENTER      loss of signal declared
4    LOS_EXIT       signal returned
5    ELASTIC        timing recovery received a beat with an illegal sample count
6    SLIP           frame sync repaired a cycle slip
7    HDR_LOST       frame sync dropped lock
8    SING           equalizer singularity, Y taps rebuilt
9    COLLAPSE       ring tracker entered collapse
10   DROP           output FIFO full, beat dropped
11   SNAP_DONE      snapshot capture complete
12   SCAN_DONE      dispersion scan complete
13   ADC_GAP        a beat arrived with ADC valid low
14   STAGE_MET      the lock criterion of the current stage was met, once per stage entry
===  =============  ==============================================================

4.9 Resets
==========

The table says what each reset does.

=========================  ======================================  ======================================
Item                       ``i_rst_n`` low                         CTRL.SOFT_RST set
=========================  ======================================  ======================================
Register file              every register to its reset value       kept, accessible
APB port                   ``o_pready`` low, no transfer           works, scan and snapshot reads fail
Datapath units             in reset                                in reset while SOFT_RST is 1
Output FIFO                in reset, ``o_tvalid`` low              kept, a presented beat is held
ADC input                  ignored                                 ignored
Parameter banks and TAG    banks to staging reset values, TAG 0    kept
PENDING and staging        cleared, staging to reset values        kept
RAMP and its target        cleared                                 kept, the next step restarts
SEQ_PENDING                cleared                                 cleared
Generation                 stopped                                 stopped, restarted for PENDING
IN_FLIGHT                  cleared                                 cleared
Block counter              restarts                                restarts
Sequencer, RETRIES, LOS    IDLE, 0, cleared                        IDLE, 0, cleared
IRQ_STATUS, IRQ_ENABLE     cleared                                 kept
SCAN_DISP                  cleared                                 kept
``o_irq``                  low                                     follows IRQ_STATUS and IRQ_ENABLE
=========================  ======================================  ======================================

The datapath reset ``o_dp_rst_n`` is a register. It is low in every cycle that
follows a cycle in which ``i_rst_n`` is low or SOFT_RST is 1. SOFT_RST stays
set until software clears it, so the datapath enters reset in the cycle after
the write that sets it completes and leaves reset in the cycle after the write
that clears it completes.

After ``i_rst_n``, no data passes the dispersion compensator until the first
commit has generated the coefficients of the set that the data carries.
