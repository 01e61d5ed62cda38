.. ============================================================================
.. index.rst: documentation of the Wainscot-PDM slice
.. ============================================================================

===================
Wainscot-PDM Slice
===================

Wainscot-PDM is a dual-polarization coherent receiver slice for one digital
subcarrier of 9.6 GBd. It equalizes and demultiplexes the two polarizations
with a 2x2 butterfly of T/2-spaced taps, adapts the taps blindly with the
constant-modulus algorithm extended for QAM, recovers one common carrier for
both polarizations by blind phase search, and demaps QPSK, 16-QAM and 64-QAM
into hard decisions and 5-bit LLRs. It takes 16 symbols per polarization in
every clock of 600 MHz and has a fixed latency.

This documentation describes version 0.9 of the slice, whose register map
has version 0x03.

The documentation has five parts:

* Wainscot-PDM Interface gives the ports, the registers and the rules of
  access,
* Wainscot-PDM Microarchitecture gives the units, their arithmetic and
  timing,
* Wainscot-PDM Verification gives the testbench, the test plan and the
  results,
* Wainscot-PDM Layout gives the place and route of the layout build,
* Design Review Record gives the review findings and their coverage.
