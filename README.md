# Tregaron-TTC

Four-channel digital TT&C receiver core for IHP SG13G2. One clock at the ADC
rate (93.333 MHz). Residual-carrier PM and suppressed-carrier BPSK, QPSK and
UQPSK downlinks, ±250 kHz Doppler at 10 kHz/s, down to 35 dB-Hz.

Test command: `make ci`
