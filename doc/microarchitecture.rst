Microarchitecture
=================

This chapter fixes the internal interfaces that several blocks share. None of it is visible at the ports of ``pg_cluster``.

Cluster bus
-----------

Every crossbar port has a request channel and a response channel, each a valid and ready handshake. A beat transfers when valid and ready are both high at a rising edge, valid never waits for ready, and a beat's payload holds while valid is high and ready low. On the initiator side the signals carry the prefix ``m_<port>_`` and on the target side ``s_<port>_``.

.. list-table::
   :header-rows: 1

   * - signal
     - direction (initiator view)
     - width
     - meaning
   * - ``req_valid``
     - out
     - 1
     -
   * - ``req_ready``
     - in
     - 1
     -
   * - ``req_addr``
     - out
     - 32
     - byte address of the beat. Each write beat carries its own address, and a read request carries the first address
   * - ``req_write``
     - out
     - 1
     -
   * - ``req_len``
     - out
     - 4
     - beats minus one of the burst, the same on every beat of a write burst
   * - ``req_last``
     - out
     - 1
     - last beat of a write burst, 1 on a read request
   * - ``req_wdata``
     - out
     - 128
     - write data, byte lane *i* for address bits 3:0 equal to *i*
   * - ``req_wstrb``
     - out
     - 16
     - byte strobes
   * - ``rsp_valid``
     - in
     - 1
     -
   * - ``rsp_ready``
     - out
     - 1
     -
   * - ``rsp_rdata``
     - in
     - 128
     - read data
   * - ``rsp_err``
     - in
     - 2
     - 00 OKAY, 10 SLVERR (target error), 11 DECERR (unmapped or refused)
   * - ``rsp_last``
     - in
     - 1
     - last beat of a read burst, 1 on a write response

A read request of length *L* returns *L+1* response beats at consecutive 16-byte addresses (INCR). A write burst is *L+1* request beats followed by exactly one response beat. A burst never crosses a 4 KB boundary. An initiator may have several requests outstanding, and responses return in request order per initiator. A target answers in request order, except the AXI4 manager, whose responses the crossbar routes by AXI ID. A narrow access (a core load or store) is one beat with strobes on the accessed bytes, and read data is returned in its 128-bit lane position. The crossbar keeps a write burst's beats together at its target. A request answered with an error still completes: a read returns *L+1* beats, all with the error code, and a write burst takes all its beats and answers once. DECERR beats carry zero data.

Crossbar ports
--------------

``pg_xbar`` takes its ports as flattened vectors, port *i* at bits ``i*W+W-1 : i*W`` of each signal of width *W*. With ``NUM_INIT = NUM_TGT = 2*NUM_CORES + 2``:

.. list-table::
   :header-rows: 1

   * - index
     - initiator
     - target
   * - *k* (0 to NUM_CORES-1)
     - core *k*'s load-store remote port
     - core *k*'s data TCM external port
   * - NUM_CORES + *k*
     - core *k*'s repair port (transfer controller, engine and self-test)
     - core *k*'s program TCM external port, with the fallback marks
   * - 2*NUM_CORES
     - host window, also used by the coordinator to read the task table
     - AXI4 manager
   * - 2*NUM_CORES + 1
     - debug module
     - register block

The crossbar arbitrates each target round robin among the initiators. Every initiator and target port has a register slice on its request path and on its response path, so a request takes two cycles from initiator to target and a response two cycles back. The crossbar decodes the address and answers unmapped addresses itself with DECERR. A target decodes only the offset bits inside its own window. An initiator sends a request to a new target only after every response to its earlier requests has returned, which keeps its responses in order without a reorder buffer. For this rule AXI reads and AXI writes count as two separate targets, because the AXI4 manager may complete them in either order. The firewall checks every request before arbitration and answers a refused one itself with DECERR. The current RTL has no firewall, so every decoded request reaches its target. With each request to the AXI4 manager target the crossbar passes the sideband ``s_axi_req_id`` (5 bits), the initiator's AXI ID: core *k*'s load-store port *k*, core *k*'s repair port 8 + *k*, the host window 16, the debug module 17.

The coordinator hands transfers of the local and global phases to a transfer controller directly as descriptor words, without placing descriptors in memory. The repair port's requests carry the rights of whatever started the transfer, as listed in :doc:`interface`.
