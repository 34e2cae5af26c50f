Estragon-MIMO interface
=======================

This document specifies what is seen at the ports and registers of
``esm_top``. Widths are the same in both builds. The behaviour between the
ports is in the specification, and the number formats in the numerics
document.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 26 8 8 58

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - 491.52 MHz clock
   * - ``rst_n``
     - in
     - 1
     - asynchronous active-low hard reset
   * - ``slot_strobe``
     - in
     - 1
     - one-cycle pulse, ``SLOT_START_DELAY`` (128) cycles before the slot's
       nominal first sample
   * - ``slot_number``
     - in
     - 10
     - slot number, sampled with ``slot_strobe``
   * - ``s_ant<p>_tdata``, p = 0 to 15
     - in
     - 32
     - sample of antenna ``4p + a``, antennas interleaved ``a`` = 0 to 3,
       I in bits 15:0, Q in bits 31:16
   * - ``s_ant<p>_tuser``
     - in
     - 5
     - bit 0 marks the first sample of a symbol (antenna 0, first CP
       sample), bits 4:1 carry the symbol number on that sample
   * - ``s_ant<p>_tvalid``
     - in
     - 1
     - one sample per cycle with TVALID high. There is no TREADY and the
       port never stalls.
   * - ``m_layer_tdata``
     - out
     - 512
     - layer ``l`` in bits ``32l+31:32l``, I in the low half
   * - ``m_layer_tkeep``
     - out
     - 64
     - four bytes per layer, set for the layers of the PRB's mask
   * - ``m_layer_tuser``
     - out
     - 40
     - see the layer TUSER table
   * - ``m_layer_tlast``
     - out
     - 1
     - last beat of a PRB packet (subcarrier 11), or a null beat
   * - ``m_layer_tvalid``, ``m_layer_tready``
     - out, in
     - 1
     - AXI4-Stream handshake
   * - ``m_sinr_tdata``
     - out
     - 256
     - layer ``l`` SINR in bits ``16l+15:16l`` (full build)
   * - ``m_sinr_tkeep``
     - out
     - 32
     - two bytes per active layer
   * - ``m_sinr_tuser``
     - out
     - 37
     - see the SINR TUSER table
   * - ``m_sinr_tlast``, ``m_sinr_tvalid``, ``m_sinr_tready``
     - out, out, in
     - 1
     - TLAST on the last PRB of an occasion. Idle in the base build.
   * - ``s_axil_aw*``, ``w*``, ``b*``, ``ar*``, ``r*``
     - 
     - 20 address, 32 data
     - AXI4-Lite slave: ``awaddr``, ``awprot``, ``awvalid``, ``awready``,
       ``wdata``, ``wstrb``, ``wvalid``, ``wready``, ``bresp``, ``bvalid``,
       ``bready``, ``araddr``, ``arprot``, ``arvalid``, ``arready``,
       ``rdata``, ``rresp``, ``rvalid``, ``rready``
   * - ``m_axi_aw*``, ``w*``, ``b*``
     - 
     - 32 address, 256 data
     - write-only AXI4 master without IDs: ``awaddr``, ``awlen``,
       ``awsize``, ``awburst``, ``awcache``, ``awprot``, ``awvalid``,
       ``awready``, ``wdata``, ``wstrb``, ``wlast``, ``wvalid``,
       ``wready``, ``bresp``, ``bvalid``, ``bready``. Idle in the base
       build. The memory behind it must be reset with ``rst_n``.
   * - ``irq``
     - out
     - 1
     - level, OR of the masked sticky status bits

Layer TUSER
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 14 66

   * - Field
     - Bits
     - Description
   * - slot
     - 9:0
     - slot number of the symbol
   * - symbol
     - 13:10
     - symbol number
   * - prb
     - 22:14
     - PRB index
   * - subcarrier
     - 26:23
     - subcarrier within the PRB, 0 to 11
   * - exponent
     - 34:27
     - int8 output exponent of the PRB
   * - floored
     - 35
     - a pivot of this PRB's factor was clamped to the floor
   * - incomplete
     - 36
     - a slice missed this data symbol or disagreed with the timeline
   * - flush
     - 37
     - null beat closing a packet at a datapath reset
   * - dropped
     - 38
     - null beat closing a packet cut by a live queue overflow
   * - backlog
     - 39
     - the beat was detected from the RE buffer

SINR TUSER
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 14 66

   * - Field
     - Bits
     - Description
   * - slot
     - 9:0
     - slot number of the occasion
   * - prb
     - 18:10
     - PRB index
   * - occasion
     - 19
     - occasion within the slot
   * - flush
     - 20
     - null beat at a datapath reset
   * - floored
     - 36:21
     - per-layer pivot floor flags
