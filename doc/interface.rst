Interface specification
=======================

This manual specifies everything that can be seen at the ports and registers
of ``vp_top``, the Vireo-PTP core. A node is either a master or a slave of a
fixed-role, two-step subset of IEEE 1588-2019 on one 1000BASE-X port. The
time of day, every message, the phase measurement and the oscillator loops are
handled in logic, so a node leaves reset and locks with no register access
when its parameters are set for its role.

Parameters
----------

==================  =======  =======================================================
Parameter           Default  Meaning
==================  =======  =======================================================
VP_MASTER_EN        1        0 removes the master scheduler, the Sync, Follow_Up,
                             Announce, Delay_Resp and Signaling transmit paths and
                             Delay_Req handling. CTRL.ROLE_MASTER then reads 0.
VP_EXTREF_EN        1        0 removes the 10 MHz sampler and channel, the external
                             PPS capture and the external-reference loops and
                             states. CTRL.EXTREF then reads 0.
VP_DMTD_LOG2        14       N = 2^VP_DMTD_LOG2, from 10 to 14. The helper clock
                             must run at 62.5 x N/(N+1) MHz.
VP_STAMP_STEP       156 x    largest change of the local DAC code between two rx
                    2^(14 -  records that keeps the stamp phase known and lets a
                    LOG2)    slave send Delay_Req (DDMTD phase detector, Stamp
                             phase). The default suits a VCXO of about 1.5 ppb
                             per code.
VP_RST_*                     reset value of the register or field whose reset
                             column names it. The defaults are listed under
                             Registers, Reset parameters. VP_RST_LOC_NOMINAL
                             and VP_RST_HLP_NOMINAL are also the power-on values
                             of the last DAC codes.
==================  =======  =======================================================

The slave-only build sets both VP_MASTER_EN and VP_EXTREF_EN to 0. Its ports
are the same, and its unused inputs are ignored.

Ports
-----

===================  ===  =====  ======  ======  =============================================
Port                 Dir  Width  Domain  Reset   Description
===================  ===  =====  ======  ======  =============================================
clk_ref_i            in   1      ref     -       62.5 MHz from the local VCXO
clk_rx_i             in   1      rx      -       62.5 MHz recovered by the PCS
clk_dmtd_i           in   1      dmtd    -       helper VCXO, 62.5 x N/(N+1) MHz
rst_por_n_i          in   1      async   -       power-on reset, active low
rst_ref_n_i          in   1      async   -       ref domain reset, active low
rst_rx_n_i           in   1      async   -       rx domain reset, active low
rst_dmtd_n_i         in   1      async   -       dmtd domain reset, active low
pcs_rx_data_i        in   16     rx      -       received octets, lane 0 in bits 7:0 first
pcs_rx_dv_i          in   2      rx      -       data valid per lane
pcs_rx_er_i          in   2      rx      -       receive error per lane
pcs_rx_sync_i        in   1      rx      -       PCS synchronized (link)
pcs_rx_bitslide_i    in   5      rx      -       comma aligner bit slide, 0 to 19 UI
pcs_tx_data_o        out  16     ref     0x0000  transmitted octets, lane 0 in bits 7:0 first
pcs_tx_en_o          out  2      ref     00      transmit enable per lane
pcs_tx_er_o          out  2      ref     00      transmit error per lane
dac_loc_sclk_o       out  1      ref     0       local DAC SPI clock, idle at SPI.mode bit 1
dac_loc_cs_n_o       out  1      ref     1       local DAC chip select, active low
dac_loc_mosi_o       out  1      ref     0       local DAC data
dac_hlp_sclk_o       out  1      ref     0       helper DAC SPI clock, idle at SPI.mode bit 1
dac_hlp_cs_n_o       out  1      ref     1       helper DAC chip select, active low
dac_hlp_mosi_o       out  1      ref     0       helper DAC data
ext_10m_i            in   1      async   -       external 10 MHz reference
ext_pps_i            in   1      async   -       external PPS, rising edge on the second
pps_o                out  1      ref     0       PPS output
apb_psel_i           in   1      ref     -       APB4 select
apb_penable_i        in   1      ref     -       APB4 enable
apb_pwrite_i         in   1      ref     -       APB4 write
apb_paddr_i          in   12     ref     -       APB4 byte address, bits 1:0 ignored
apb_pwdata_i         in   32     ref     -       APB4 write data
apb_pstrb_i          in   4      ref     -       APB4 byte strobes
apb_pprot_i          in   3      ref     -       APB4 protection, ignored
apb_prdata_o         out  32     ref     0       APB4 read data
apb_pready_o         out  1      ref     0       APB4 ready
apb_pslverr_o        out  1      ref     0       APB4 error, for an unmapped address
irq_o                out  1      ref     0       level interrupt
===================  ===  =====  ======  ======  =============================================

Every output is driven from a flop of its domain. The reset column gives the
value of an output while the reset of its domain is asserted, that is until
two cycles after the reset input rises (see Resets). The DAC pins take it
only on the power-on reset, and a ref reset alone leaves them running
(Oscillator control, Resets). Once the power-on reset has ended, both SCLK
pins rest at SPI.mode bit 1 (CPOL) between frames.

The GMII-16 interface carries two octets per cycle, and an SFD can be in
either lane on receive. The SPI, PPS and APB timing, the frame formats and
the register map are given in the unit sections below.

Clocks
------

The three clocks are asynchronous to each other. The ref clock also clocks the
APB port, and the register port is in the ref domain. The rx clock and the ref
clock are sampled as data by the DDMTD detector in the dmtd domain, and the
external 10 MHz is sampled there too. vp_tod samples the external 10 MHz and
PPS inputs again in the ref domain, each through its own two-flop
synchronizer.

Resets
------

Each reset input is asserted asynchronously and released through a
synchronizer in its own domain, two cycles of that domain's clock after the
input rises. The power-on reset is combined with each domain reset, so it
resets everything, and it alone resets the DAC output stage of vp_osc. A reset
of one domain alone is legal at any time. A crossing is flushed on both sides
while either side is in reset, and the side that stays up sees the other as
down.

==========  =========================================================================
Reset       Outcome
==========  =========================================================================
power-on    Every flop returns to its reset value. Both DACs are taken to be at
            their nominal codes, and the first frame to each DAC starts from there.
ref         The time of day returns to zero and PPS stops until it counts to the
            next second. Every register, counter and interrupt returns to its reset
            value, and PREADY is low, so no APB transfer completes. The protocol
            engine, calibration and servo restart. A DAC frame in flight finishes
            unchanged, both DACs keep their codes, and the servo restarts from
            them. The rx side discards any frame in the receive FIFO and any frame
            in progress. The dmtd side drops samples until the ref side is up.
rx          The link is down as seen from ref, with the usual link-down outcome in
            the servo and the protocol engine. The receive FIFO is flushed, and a
            frame already started on the ref side is closed with status PHY
            error, so no partial frame ends with status good. After release the
            link comes up when sync is high, with a new link epoch and a newly
            latched bit slide.
dmtd        The ref side sees the DDMTD detector as down: no samples, averages not
            valid, receive stamps coarse. The helper loop returns to its first
            state, so the servo loses helper lock and a tracking slave enters
            holdover. After release the helper locks again and the slave relocks.
==========  =========================================================================

An APB access that starts in the first cycle after the ref reset input rises
is held with PREADY low until the synchronized reset releases and then
completes normally. A frame whose SFD arrives in the first rx cycle after the
rx reset releases is handled as given in Ethernet MAC, Resets.

Where requests meet
-------------------

Each place where two requests can meet on one register or resource is
specified in the section of the unit that holds it: an APB write and a
hardware update of one register or counter (Registers), a software step and a
servo step (Time of day), two messages due in the same cycle and the writers
of the exchange assembler (Protocol engine), and two requests to one DAC
(Oscillator control).

.. include:: spec/mac.rst

.. include:: spec/ptp.rst

.. include:: spec/ptp_model.rst

.. include:: spec/tod.rst

.. include:: spec/dmtd.rst

.. include:: spec/cal.rst

.. include:: spec/servo.rst

.. include:: spec/osc.rst

.. include:: spec/csr.rst
