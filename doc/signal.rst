==============
3. Line signal
==============

3.1 Superframe
==============

Both polarizations carry aligned superframes. A superframe is a 64-symbol
header followed by K pilot intervals of N symbols. Every interval begins with
one pilot, and the remaining N - 1 symbols carry data. A superframe therefore
holds 64 + K N symbols, at most 16,448.

The table gives the programmable range of the two sizes.

=========  ===========  ================================
Size       Range        Register field
=========  ===========  ================================
N          32 to 256    ``pilot_n`` of the parameter set
K          8 to 64      ``frame_k`` of the parameter set
=========  ===========  ================================

3.2 Sequence generator
======================

Headers and pilots come from Fibonacci shift registers of length L with one
middle tap t. The state is s[1] to s[L]. Each step forms
new = s[L] XOR s[t], emits new as the next bit, and shifts, so that s[k+1]
takes s[k] and s[1] takes new. A state written as a number has s[1] as its
least significant bit.

The table lists the three generators.

=========  ==================  ==========================  ==========================
Use        Polynomial          Start state                 Restart
=========  ==================  ==========================  ==========================
X header   x^7 + x^6 + 1       0x7F                        constant sequence
Y header   x^7 + x^3 + 1       0x7F                        constant sequence
Pilots     x^9 + x^5 + 1       0x1FF (X), 0x0A5 (Y)        at every header
=========  ==================  ==========================  ==========================

Header symbol k (k = 0 to 63) is the QPSK index q = 2 b[2k] + b[2k + 1],
where b[0] is the first bit of the generator. Pilot j of a superframe is
q = 2 p[2j] + p[2j + 1] in the same way. The first X header symbols are
0, 0, 0, 2, 0, 0, 3, 0 and the first Y header symbols are
0, 1, 3, 1, 2, 0, 2, 2.

3.3 Constellations and labels
=============================

A QPSK index q places a header or pilot symbol on the outer ring at angle
q pi/2, so q = 0 is on the positive real axis and q = 1 on the positive
imaginary axis.

Ring 8QAM has eight points at angles m pi/4 (m = 0 to 7). Even m lie on the
outer ring of radius r_o and odd m on the inner ring of radius r_i. The ring
ratio r_o / r_i is programmable from 1.5 to 3.0, and the transmitter sends
unit mean power. Header and pilot symbols are outer-ring points, so after a
pi/4 rotation of every symbol not classed inner, all symbols share one
fourth-power sign.

The label of point m is (b2 b1 b0) = m XOR (m >> 1), a Gray code over the
eight angles. The table lists it.

=====  =========  =====  ==============
m      Angle      Ring   b2 b1 b0
=====  =========  =====  ==============
0      0          outer  0 0 0
1      pi/4       inner  0 0 1
2      pi/2       outer  0 1 1
3      3 pi/4     inner  0 1 0
4      pi         outer  1 1 0
5      5 pi/4     inner  1 1 1
6      3 pi/2     outer  1 0 1
7      7 pi/4     inner  1 0 0
=====  =========  =====  ==============

In QPSK mode every data symbol lies on one ring at angle q pi/2 and carries
(b1 b0) = q XOR (q >> 1). Bit b0 is sent first in both modes.

A log-likelihood ratio is log P(b = 0) / P(b = 1), so a positive LLR favours
a zero.

3.4 Pulse and rates
===================

The line symbol rate is 42.67 GBd with root-raised-cosine pulses of roll-off
0.2. The ADCs sample at 85.33 GS/s, two samples per symbol, and each lane
delivers 2P samples per clock of 333.3 MHz.
