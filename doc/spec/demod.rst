3.6 tg_demod
============

tg_demod takes the channel stream at R_CH and rotates each channel's samples
by a residual-phase estimate. The rotated quadrature component is the PM
output ``pm_o``, which carries the ranging tones and any PSK subcarrier to
tg_rng. The rotation is one pipeline shared by the four channels in their
slots, and every sample passes through the same stages in every mode, so the
latency from ``cs_i`` to ``pm_o`` is fixed.

3.6.1 Ports
-----------

The ports are listed in the following table.

========= ===== ======================== ===============================================
Port      Dir   Type                     Description
========= ===== ======================== ===============================================
clk_i     in    logic                    ADC sample clock
rst_ni    in    logic                    Asynchronous reset, active low
cs_i      in    cs_sample_t              Channel stream from tg_chan
cfg_i     in    chan_cfg_t [NumChan]     Active channel configuration
state_i   in    sup_state_e [NumChan]    Supervisor states
loop_i    in    loop_status_t [NumChan]  Loop status from tg_cloop
pm_o      out   pm_sample_t              PM quadrature output, epoch flag carried along
sym_o     out   sym_iq_t                 Symbol-rate I and Q for tg_cloop
soft_o    out   soft_sym_t               Soft symbols
snr_o     out   snr_t                    Symbol SNR per epoch
========= ===== ======================== ===============================================

3.6.2 Residual-Phase Rotation
-----------------------------

Each channel has a residual phase phi (cycles, Q0.40). A sample x = re + j im
of the channel is rotated by -phi:

    y_re = (re * cos(2 pi phi) + im * sin(2 pi phi) + 2^14) >> 15

    y_im = (im * cos(2 pi phi) - re * sin(2 pi phi) + 2^14) >> 15

with sine and cosine of the top 18 bits of phi at amplitude 32,767, and both
results saturated to 16 bits. ``pm_o.value`` is y_im, and ``pm_o.chan`` and
``pm_o.epoch`` are those of the sample. ``pm_o`` is valid 8 cycles after the
sample on ``cs_i`` (one channel-sample per slot, as on the input).

3.6.3 Residual-Phase Loop
-------------------------

phi comes from a narrowband first-order loop with a tangent-type detector. The
rotated y_re and y_im of a channel are summed over blocks of 64 channel
samples (10.97 us). At the end of each block the CORDIC angle of the two sums
is folded into [-1/4, 1/4) cycles, which is arctan(Q/I) and ignores the sign of
the in-phase sum. The folded angle e (Q0.32) updates the channel's phase:

    phi = phi + e * 2^-13 mod 1

The update rate is R_CH / 64 = 91.15 kHz and the loop gain 2^-13, so the
noise bandwidth is 2.8 Hz and the time constant 90 ms. The loop removes the
static and slow phase error left by the carrier loop. It follows the tone
modulation only weakly, with a relative gain of about 2.8 Hz divided by the
tone frequency, and the rotation then moves the measured tone phase in
proportion. For a 4 kHz tone at 0.25 rad among five such tones the shift is
about 1e-4 cycles. The shift falls in inverse proportion to the tone
frequency, to about 4e-6 cycles (40 ps) for a 100 kHz major tone. The new phase
applies from the first sample of the channel that enters the rotation at
least 28 cycles after the last sample of the block.

The loop runs only when the channel is enabled, its modulation is PM, its
supervisor state is TRACK and its carrier loop is in PLL mode. Otherwise phi
and the block sums of the channel are held at 0.

In the suppressed-carrier modes (BPSK, QPSK and UQPSK) phi is therefore 0 and
the samples still pass the same pipeline with the same latency. The Costas
loop in tg_cloop must see the whole NCO phase error. A rotation that absorbed
part of it would leave the NCO off the carrier, and the Doppler, the
integrated carrier phase and the DDS word would all be wrong.

3.6.4 Symbol Path
-----------------

The symbol path feeds ``sym_o`` with unrotated symbol-rate I and Q, which
tg_cloop uses for the Costas discriminator and the data-removed FLL. It is
unrotated for the reason given in 3.6.3. The subcarrier loop, the symbol
synchronizer, the soft symbols and the symbol-SNR estimate are not built.
``sym_o.valid``, ``soft_o.valid`` and ``snr_o.valid`` are held low and their
other fields are 0, so the COSTAS loop mode receives no discriminator input
and records carry no symbol SNR.

3.6.5 Reset
-----------

A reset sets every residual phase, block sum and block count to 0 and holds
every output valid low. The rotation pipeline carries no state across
samples other than the residual phase, so the first ``pm_o`` sample after
reset is a rotation by 0.
