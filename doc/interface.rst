Vantaa-EQ interface specification
=================================

Vantaa-EQ equalizes and carrier-recovers dual-polarization coherent records. Four real ADC
tributaries (XI, XQ, YI, YQ) pass ingest (unpacking, deskew, DC removal and gain normalization),
a Farrow resampler, a 4x4 real MIMO filter, a 2x2 complex butterfly, frequency derotation and
blind phase search, and leave as symbols and Gray-demapped decisions with PRBS bit-error counts.
Two builds share one core. The memory build (``vn_eq_mem_top``) reads records and writes results
over a 512-bit AXI4 master. The stream build (``vn_eq_stream_top``) takes records on a 512-bit
AXI4-Stream and sends results on another. Both have an AXI4-Lite register port and one level
interrupt.

This document specifies what is seen at the ports and registers. Everything runs on one clock,
``clk_i``, at 400 MHz.

Ports
-----

Ports common to both builds:

.. list-table::
   :header-rows: 1
   :widths: 28 8 10 54

   * - Port
     - Dir
     - Width
     - Function
   * - ``clk_i``
     - in
     - 1
     - Clock for datapath, buses and registers.
   * - ``rst_ni``
     - in
     - 1
     - Asynchronous active-low reset. Deassertion is synchronized inside the block (two clocks).
   * - ``s_axil_aw*``, ``s_axil_w*``, ``s_axil_b*``
     - 
     - 
     - AXI4-Lite write channels: 20-bit byte address, 32-bit data, 4 strobes, ``awprot`` ignored.
   * - ``s_axil_ar*``, ``s_axil_r*``
     - 
     - 
     - AXI4-Lite read channels: 20-bit byte address, 32-bit data, ``arprot`` ignored.
   * - ``irq_o``
     - out
     - 1
     - Level interrupt, the OR of the enabled interrupt status bits.

Memory build only:

.. list-table::
   :header-rows: 1
   :widths: 28 8 10 54

   * - Port
     - Dir
     - Width
     - Function
   * - ``m_axi_ar*``, ``m_axi_r*``
     - 
     - 
     - AXI4 read channels: 40-bit address, 4-bit ID (always 0), INCR bursts of up to 16 beats of
       512 bits (``arsize`` 6), ``arcache`` 0011, ``arprot`` 000.
   * - ``m_axi_aw*``, ``m_axi_w*``, ``m_axi_b*``
     - 
     - 
     - AXI4 write channels: 40-bit address, 4-bit ID (always 0), INCR bursts of up to 16 beats of
       512 bits, byte strobes.

Stream build only:

.. list-table::
   :header-rows: 1
   :widths: 28 8 10 54

   * - Port
     - Dir
     - Width
     - Function
   * - ``s_axis_tvalid_i``, ``s_axis_tready_o``, ``s_axis_tdata_i``, ``s_axis_tkeep_i``, ``s_axis_tlast_i``
     - 
     - 512
     - Record input, one packet per record, layout as in a record in memory.
   * - ``m_axis_tvalid_o``, ``m_axis_tready_i``, ``m_axis_tdata_o``, ``m_axis_tkeep_o``, ``m_axis_tlast_o``, ``m_axis_tuser_o``
     - 
     - 512
     - Result output, one beat per vector, one packet per record.

No port accepts a transfer while the logic behind it is in reset. Every VALID and READY output is
low while ``rst_ni`` is asserted and until its synchronized deassertion.

Fixed-point accuracy
--------------------

The output SNR must lie within 0.3 dB of that of a double-precision model of the same algorithms,
which computes every unit on real numbers without rounding, saturation or table lookups. The 0.3 dB
is divided among the units of the chain as in the table below. The loss of a unit is the drop in
output SNR when the chain is computed in fixed point up to and including the unit and on real
numbers after it, against the same chain ending one unit earlier. The loss of the adaptation
arithmetic is the drop from an engine with unrounded errors, gradients, increments and coefficient
registers to the block's own engine, both adapting from the same taps. Every unit must stay within
its share in both polarizations, and the losses of all units together within 0.3 dB.

.. list-table:: Fixed-point loss allowed per unit
   :header-rows: 1
   :widths: 26 12 62

   * - Unit
     - Share
     - Arithmetic covered
   * - Ingest DC and gain
     - 0.02 dB
     - DC and gain correction, rounded and saturated to 12 bits
   * - Anti-alias filter
     - 0.02 dB
     - Filter output rounded to 13 bits
   * - Resampler
     - 0.03 dB
     - The three roundings of the cubic interpolator and its saturation to 13 bits
   * - MIMO filter
     - 0.02 dB
     - 16-bit multiplier coefficients, output rounded and saturated to 14 bits
   * - Butterfly
     - 0.02 dB
     - 16-bit multiplier coefficients, output rounded and saturated to 14 bits
   * - Frequency removal
     - 0.02 dB
     - Derotation by the phase table, output rounded and saturated to 14 bits
   * - Phase search
     - 0.07 dB
     - Test-phase tables, quantized and limited distances, derotation of the chosen phase
   * - Adaptation arithmetic
     - 0.05 dB
     - Decision and constant-modulus errors, gradient sums and rounded increments
   * - All units
     - 0.25 dB
     - The remaining 0.05 dB is kept for the units acting together

The shares were set from the 0.3 dB target and the arithmetic of each unit, not from measured
losses, with 0.02 dB for a unit whose only loss is the rounding of its output (the loss of rounding
noise 23 dB below an output SNR of 21 dB), 0.03 dB for the resampler's three roundings, and larger
shares for the phase search and the adaptation engine, whose quantized distances and errors can
change a decision or an update.

The shares are checked by the noise budget of the verification plan (``make noise-budget``,
section Fixed-point noise budget) in the steady state, on the channels of the two accuracy records
and on the same channels at 4 samples per symbol with the ingest loops on.

.. include:: interface/registers.rst

.. include:: interface/control.rst

.. include:: interface/ingest.rst

.. include:: interface/antialias.rst

.. include:: interface/buses.rst

.. include:: interface/resampler.rst

.. include:: interface/equalizer.rst

.. include:: interface/carrier.rst

.. include:: interface/adapt.rst

.. include:: interface/decide.rst

.. include:: interface/stats.rst
