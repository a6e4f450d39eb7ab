Host top
========

``cnmp_host_top`` holds the host units and the nets between them, and no other
logic. The reset input is released through ``cnmp_rst_sync`` before it reaches
any unit. Every port is listed below, and the packed types are those of
``cnmp_pkg``.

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
   * - ``m_axi_awid``
     - out
     - 6
     - AXI4 master write address
   * - ``m_axi_awaddr``
     - out
     - 64
     -
   * - ``m_axi_awlen``
     - out
     - 8
     -
   * - ``m_axi_awsize``
     - out
     - 3
     -
   * - ``m_axi_awburst``
     - out
     - 2
     -
   * - ``m_axi_awvalid``
     - out
     - 1
     -
   * - ``m_axi_awready``
     - in
     - 1
     -
   * - ``m_axi_wdata``
     - out
     - 512
     - AXI4 master write data
   * - ``m_axi_wstrb``
     - out
     - 64
     -
   * - ``m_axi_wlast``
     - out
     - 1
     -
   * - ``m_axi_wvalid``
     - out
     - 1
     -
   * - ``m_axi_wready``
     - in
     - 1
     -
   * - ``m_axi_bid``
     - in
     - 6
     - AXI4 master write response
   * - ``m_axi_bresp``
     - in
     - 2
     -
   * - ``m_axi_bvalid``
     - in
     - 1
     -
   * - ``m_axi_bready``
     - out
     - 1
     -
   * - ``m_axi_arid``
     - out
     - 6
     - AXI4 master read address
   * - ``m_axi_araddr``
     - out
     - 64
     -
   * - ``m_axi_arlen``
     - out
     - 8
     -
   * - ``m_axi_arsize``
     - out
     - 3
     -
   * - ``m_axi_arburst``
     - out
     - 2
     -
   * - ``m_axi_arvalid``
     - out
     - 1
     -
   * - ``m_axi_arready``
     - in
     - 1
     -
   * - ``m_axi_rid``
     - in
     - 6
     - AXI4 master read data
   * - ``m_axi_rdata``
     - in
     - 512
     -
   * - ``m_axi_rresp``
     - in
     - 2
     -
   * - ``m_axi_rlast``
     - in
     - 1
     -
   * - ``m_axi_rvalid``
     - in
     - 1
     -
   * - ``m_axi_rready``
     - out
     - 1
     -
   * - ``s_axi_db_awid``
     - in
     - 4
     - AXI4 doorbell slave write address
   * - ``s_axi_db_awaddr``
     - in
     - 16
     -
   * - ``s_axi_db_awlen``
     - in
     - 8
     -
   * - ``s_axi_db_awsize``
     - in
     - 3
     -
   * - ``s_axi_db_awburst``
     - in
     - 2
     -
   * - ``s_axi_db_awvalid``
     - in
     - 1
     -
   * - ``s_axi_db_awready``
     - out
     - 1
     -
   * - ``s_axi_db_wdata``
     - in
     - 32
     - AXI4 doorbell slave write data
   * - ``s_axi_db_wstrb``
     - in
     - 4
     -
   * - ``s_axi_db_wlast``
     - in
     - 1
     -
   * - ``s_axi_db_wvalid``
     - in
     - 1
     -
   * - ``s_axi_db_wready``
     - out
     - 1
     -
   * - ``s_axi_db_bid``
     - out
     - 4
     - AXI4 doorbell slave write response
   * - ``s_axi_db_bresp``
     - out
     - 2
     -
   * - ``s_axi_db_bvalid``
     - out
     - 1
     -
   * - ``s_axi_db_bready``
     - in
     - 1
     -
   * - ``s_axi_db_arid``
     - in
     - 4
     - AXI4 doorbell slave read address
   * - ``s_axi_db_araddr``
     - in
     - 16
     -
   * - ``s_axi_db_arlen``
     - in
     - 8
     -
   * - ``s_axi_db_arsize``
     - in
     - 3
     -
   * - ``s_axi_db_arburst``
     - in
     - 2
     -
   * - ``s_axi_db_arvalid``
     - in
     - 1
     -
   * - ``s_axi_db_arready``
     - out
     - 1
     -
   * - ``s_axi_db_rid``
     - out
     - 4
     - AXI4 doorbell slave read data
   * - ``s_axi_db_rdata``
     - out
     - 32
     -
   * - ``s_axi_db_rresp``
     - out
     - 2
     -
   * - ``s_axi_db_rlast``
     - out
     - 1
     -
   * - ``s_axi_db_rvalid``
     - out
     - 1
     -
   * - ``s_axi_db_rready``
     - in
     - 1
     -
   * - ``s_apb_psel``
     - in
     - 1
     - APB4 register slave
   * - ``s_apb_penable``
     - in
     - 1
     -
   * - ``s_apb_pwrite``
     - in
     - 1
     -
   * - ``s_apb_paddr``
     - in
     - 16
     -
   * - ``s_apb_pwdata``
     - in
     - 32
     -
   * - ``s_apb_pstrb``
     - in
     - 4
     -
   * - ``s_apb_pprot``
     - in
     - 3
     -
   * - ``s_apb_prdata``
     - out
     - 32
     -
   * - ``s_apb_pready``
     - out
     - 1
     -
   * - ``s_apb_pslverr``
     - out
     - 1
     -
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

