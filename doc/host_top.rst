Host top
========

``cnmp_host_top`` holds the host units and the nets between them, and no other
logic. The reset input is released through ``cnmp_rst_sync`` before it reaches
any unit. Every port is listed below, with the packed types of ``cnmp_pkg``.
A bus channel is one row, whose widths name each signal by its suffix
(``m_axi_aw*`` with ``id 6`` is ``m_axi_awid``, 6 bits).

The parameter ``NUM_CHANNELS`` (default 12) sets the number of channel ports
that are built. The channel port arrays have ``NUM_CHANNELS`` entries, and the
splitter and merge inputs of channels that are not built are tied off, so
those channels stay idle. ``CHANNEL_MASK`` must not name a channel at or past
``NUM_CHANNELS``.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - 533 MHz clock
   * - ``rst_n``
     - in
     - 1
     - asynchronous reset, active low
   * - ``m_axi_aw*``
     - out, ``ready`` in
     - id 6, addr 64, len 8, size 3, burst 2, valid 1, ready 1
     - AXI4 master write address
   * - ``m_axi_w*``
     - out, ``ready`` in
     - data 512, strb 64, last 1, valid 1, ready 1
     - AXI4 master write data
   * - ``m_axi_b*``
     - in, ``ready`` out
     - id 6, resp 2, valid 1, ready 1
     - AXI4 master write response
   * - ``m_axi_ar*``
     - out, ``ready`` in
     - id 6, addr 64, len 8, size 3, burst 2, valid 1, ready 1
     - AXI4 master read address
   * - ``m_axi_r*``
     - in, ``ready`` out
     - id 6, data 512, resp 2, last 1, valid 1, ready 1
     - AXI4 master read data
   * - ``s_axi_db_aw*``
     - in, ``ready`` out
     - id 4, addr 16, len 8, size 3, burst 2, valid 1, ready 1
     - AXI4 doorbell slave write address
   * - ``s_axi_db_w*``
     - in, ``ready`` out
     - data 32, strb 4, last 1, valid 1, ready 1
     - AXI4 doorbell slave write data
   * - ``s_axi_db_b*``
     - out, ``ready`` in
     - id 4, resp 2, valid 1, ready 1
     - AXI4 doorbell slave write response
   * - ``s_axi_db_ar*``
     - in, ``ready`` out
     - id 4, addr 16, len 8, size 3, burst 2, valid 1, ready 1
     - AXI4 doorbell slave read address
   * - ``s_axi_db_r*``
     - out, ``ready`` in
     - id 4, data 32, resp 2, last 1, valid 1, ready 1
     - AXI4 doorbell slave read data
   * - ``s_apb_p*``
     - in, ``rdata``, ``ready``, ``slverr`` out
     - sel 1, enable 1, write 1, addr 16, wdata 32, strb 4, prot 3, rdata 32, ready 1, slverr 1
     - APB4 register slave
   * - ``host_ctl_req_valid``
     - out
     - ``NUM_CHANNELS``
     - request of channel ``c`` in bit ``c``
   * - ``ctl_host_req_ready``
     - in
     - ``NUM_CHANNELS``
     - the controller takes the request of channel ``c``
   * - ``host_ctl_req``
     - out
     - ``NUM_CHANNELS`` x ``chan_req_t`` (653)
     - packet write or read request, entry ``c`` for channel ``c``
   * - ``ctl_host_rsp_valid``
     - in
     - ``NUM_CHANNELS``
     - response of channel ``c``, never backpressured
   * - ``ctl_host_rsp``
     - in
     - ``NUM_CHANNELS`` x ``chan_rsp_t`` (641)
     - response header and payload, entry ``c`` for channel ``c``
   * - ``irq``
     - out
     - 1
     - any enabled bit of ``IRQ_STATUS`` set

The channel arrays are packed with channel 0 in the lowest bits, so
``host_ctl_req[c]`` is a whole ``chan_req_t``. The AXI4 channels carry no
lock, cache, protection, QoS, region or user signals. The master uses INCR
bursts only, and writes carry full strobes.

Error log and counters
----------------------

The register block takes its events from three units. The descriptor fetch
gives ``df_regs_err_*`` for a refused descriptor and a descriptor that stops
on an AXI read error, with the ring position. The merge gives
``mg_regs_err_*`` for every aborted bag, with its merge slot, bag number,
descriptor slot and, where a rank chunk, a channel port report or a link
loss seen by the splitter set the cause, the destination. It also gives the completion write errors, the bag
counts, the completions and the stale drops. The splitter gives
``sp_regs_desc_*`` when a descriptor starts, so the registers can turn the
merge's descriptor slot into a ring position. The splitter and the channel
ports log nothing themselves, because every bag they abort reaches the merge
and is logged there once.

