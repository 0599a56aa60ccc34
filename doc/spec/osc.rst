Oscillator control
------------------

vp_osc turns code requests into SPI frames for the local and the helper DAC.
Each DAC has one waiting register, a shifter and a last-code register. A
request from the servo, or a write to MAN_LOC or MAN_HLP in manual mode
(CTRL.DAC_MANUAL), goes into the waiting register and replaces any code still
waiting there. In manual mode servo requests are ignored, and outside it
manual writes are.

Load
~~~~

When the shifter is idle and a code waits, the code is taken from the waiting
register and limited in one cycle, and the frame starts in the next:

#. ``c = min(max(request, MIN), MAX)`` with the clamp register of that DAC,
#. ``c = last + max(min(c - last, SLEW), -SLEW)`` with the slew field of that
   DAC and the last loaded code,
#. ``last = c``. The limit flags are set: upward when the request was above
   ``c``, downward when it was below. They hold until the next load.

The limits are applied against the last code actually loaded, so no sequence
of requests moves a DAC by more than SLEW per frame. A request that arrives in
the cycle in which the waiting code is taken becomes the next waiting code.
``last`` and the limit flags change in the cycle in which chip select falls,
the holdover average one cycle later and ``hold_avg`` one cycle after that.
With MIN above MAX the clamp gives MAX for every request, so MAX stays the
upper bound of every code loaded.

SPI frame
~~~~~~~~~

A frame is 16 bits, MSB first. SCLK half periods last SPI.divider ref cycles
(0 acts as 1). Chip select is low for 32 half periods plus one ref cycle
before the first and one after the last, with SCLK at its idle level (the
CPOL bit, SPI.mode bit 1) in those two cycles and while chip select is high.
Bit ``15 - i`` is on MOSI from the start of the frame (bit 15) or the start
of half period ``2i`` until the end of half period ``2i + 1``. SCLK is at its
active level in the odd half periods with CPHA (SPI.mode bit 0) clear and in
the even ones with CPHA set, so in every mode the DAC samples at the start of
the odd half periods, on the rising SCLK edge in modes 0 and 3 and on the
falling edge in modes 1 and 2. MOSI is low while chip select is high. The
mode and divider are taken when the code is limited and held to the end of
the frame. With the reset divider of 2 chip select is low for 66 ref cycles,
and a new frame can start two cycles after it rises.

``spi_busy`` is high from the cycle after a code is taken until chip select
rises, for either DAC. ``osc_evt_spi`` pulses once for every frame that ends.
When both DACs end a frame in the same cycle, the second pulse follows in the
next cycle.

Holdover average
~~~~~~~~~~~~~~~~

While ``srv_track`` is high, every load of the local DAC updates
``avg = avg + ((c << 16) - avg) >>> HOLD_TAU`` with ``avg`` a 32-bit value
with 16 fraction bits. The first such load after ``srv_track`` rises sets
``avg = c << 16`` instead, so a holdover soon after lock starts from the
tracked code and not from an average still pulled towards an older one.
``hold_avg`` is ``(avg + 2^15) >> 16``. A power-on reset sets ``avg`` to the
local nominal code.

Resets
~~~~~~

The output stage (the limit stage, shifters, the frame in flight with its
mode and divider, the last codes, the limit flags, the holdover average and
the SPI pins) is reset only by the power-on reset. The last codes take the
nominal codes ``VP_RST_LOC_NOMINAL`` and ``VP_RST_HLP_NOMINAL``. A ref reset
alone lets a frame in flight finish unchanged and leaves both DACs where they
are.

The waiting registers and the copies of the configuration that feed the limit
stage are updated only while the ref domain is out of reset. The waiting
registers are cleared one cycle after the ref reset asserts, and no code is
taken while it is asserted. Because the configuration registers and the servo
change asynchronously when the ref reset asserts, the limit stage reads only
these registered copies, and the decision to start a frame passes through one
flop before the shifter moves. A code or a setting (for example a new SPI mode
written just before) that is caught in the reset's setup window therefore
starts either a whole frame made from the values of the cycle before, or none.
A request or manual write in the first cycle after the ref reset releases is
accepted.

Registers
~~~~~~~~~

============  =====================  ==========================================
Register      Fields                 Use
============  =====================  ==========================================
LOC_NOMINAL   15:0                   servo nominal code of the local DAC
LOC_CLAMP     min 15:0, max 31:16    clamp of the local DAC
HLP_NOMINAL   15:0                   servo nominal code of the helper DAC
HLP_CLAMP     min 15:0, max 31:16    clamp of the helper DAC
SLEW          local 15:0,            largest change per frame
              helper 31:16
SPI           divider 7:0, mode 9:8  SCLK divider and SPI mode
HOLD_TAU      4:0                    holdover average time constant (2^tau
                                     loads)
MAN_LOC       15:0                   manual code for the local DAC, write to send
MAN_HLP       15:0                   manual code for the helper DAC, write to send
DAC_LAST      local 15:0,            last loaded codes
              helper 31:16
HOLD_AVG      15:0                   holdover average code
============  =====================  ==========================================
