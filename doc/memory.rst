Load-store unit and data TCM
============================

Each core has two load-store units, units ``NUM_UNITS-2`` and ``NUM_UNITS-1``, and a 64 KB data TCM. Each load-store unit has its own port into the data TCM, and the crossbar reaches it through a third, external port. The data TCM is built from four banks of 4096 words of 39 bits (32 data bits and 7 SECDED check bits), word-interleaved on address bits 3:2. Each bank is a single-port RAM behind the RAM wrapper, which the ASAP7 build makes of two 2048 x 39 macros (RAM macros below).

.. list-table::
   :header-rows: 1

   * - address bits (byte offset in the data TCM)
     - use
   * - 1:0
     - byte within the word
   * - 3:2
     - bank
   * - 15:4
     - word within the bank

Access pipeline
---------------

A memory operation computes its address in EX1 and registers it, so bank arbitration in EX2 starts from a register. In EX2 the banks are arbitrated and the RAM is read or written. In EX3 the read word is checked and corrected, the accessed bytes are aligned and extended, and the load result is written to the register file. A word store encodes its data in EX1 and writes the whole word with fresh check bits in EX2 without reading it.

An address below 0x0001_0000 is local. Any other address is remote and goes through the core's remote port (see Remote accesses below).

Bank arbitration
----------------

In every cycle each bank serves at most one access. The requests are served in this order of priority:

1. the initialisation after reset,
2. a merge write-back,
3. an external-port beat that has reached its guaranteed slot,
4. the two load-store ports, in bundle order,
5. other external-port beats.

When both load-store ports access one bank in the same cycle, the pipeline holds for one cycle and the two accesses are served in bundle order: loads first, then stores in original slot order. Accesses to different banks go in parallel. An external-port beat is served in a cycle in which none of the banks it touches is used by the core. A beat that has waited five cycles becomes due. From then on it takes its banks ahead of the load-store ports, and the pipeline holds in every cycle in which a port needs one of them. A merge write-back or a locked word can still delay a due beat, but the beat is served by its eighth cycle. A beat can therefore cost the core up to three hold cycles, counted in HOLD_EXT.

Sub-word stores
---------------

A halfword or byte store (STH, STB) goes through the merge buffer of its port. Each buffer holds one merge. The buffer reads the word in EX2, corrects it and merges the new bytes in EX3, and writes the whole word back with fresh check bits in the next cycle, a bank cycle of its own. A core access to that bank in the write-back cycle holds the pipeline for one cycle. A sub-word store whose port's buffer is still busy holds the pipeline until the buffer writes back.

From the merge's read until its write-back the word is locked, which lasts at most two cycles. Every other access to that word waits until the write-back: a load or store of either port (the pipeline holds), the other port's merge and the external port. So a later load of the word always returns the merged data, and a later store is never overwritten by an older merge. Two sub-word stores of one bundle to one word are merged one after the other in slot order, and both take effect. Where they overlap, the higher slot's bytes win.

If the merge's read finds an uncorrectable error, the merge writes nothing and raises the uncorrectable-error event described below. The word is left as it was and the store is lost.

Error correction
----------------

Every word is protected by the Hsiao SECDED code below. Bits 31:0 of a code word are the data bits ``d0`` .. ``d31`` and bits 38:32 the check bits ``c0`` .. ``c6``, which is also the layout in the RAM. Check bit ``cj`` is the XOR of the data bits whose H column has bit *j* set. Every data column has weight 3, every check column weight 1, and each row covers 13 or 14 data bits. The all-zero word is a valid code word.

H columns of the 39 code bits, with the check equations each bit takes part in:

=========  ==============  ==================
code bit   H (c6 .. c0)    in equations of
=========  ==============  ==================
0          0001011         c0, c1, c3
1          0010011         c0, c1, c4
2          0100011         c0, c1, c5
3          1000011         c0, c1, c6
4          0001101         c0, c2, c3
5          0010101         c0, c2, c4
6          0100101         c0, c2, c5
7          1000101         c0, c2, c6
8          0011001         c0, c3, c4
9          0101001         c0, c3, c5
10         1001001         c0, c3, c6
11         0110001         c0, c4, c5
12         1010001         c0, c4, c6
13         0001110         c1, c2, c3
14         0010110         c1, c2, c4
15         0100110         c1, c2, c5
16         1000110         c1, c2, c6
17         0011010         c1, c3, c4
18         0101010         c1, c3, c5
19         1001010         c1, c3, c6
20         0110010         c1, c4, c5
21         1010010         c1, c4, c6
22         1100010         c1, c5, c6
23         0011100         c2, c3, c4
24         0101100         c2, c3, c5
25         1001100         c2, c3, c6
26         0110100         c2, c4, c5
27         1010100         c2, c4, c6
28         1100100         c2, c5, c6
29         1011000         c3, c4, c6
30         1101000         c3, c5, c6
31         1110000         c4, c5, c6
32         0000001         c0
33         0000010         c1
34         0000100         c2
35         0001000         c3
36         0010000         c4
37         0100000         c5
38         1000000         c6
=========  ==============  ==================

On a read the syndrome is the XOR of the stored check bits and the check bits recomputed from the stored data.

.. list-table::
   :header-rows: 1

   * - syndrome
     - outcome
   * - zero
     - no error
   * - equal to the H column of code bit *i*
     - single-bit error in bit *i*, corrected. ECC_COUNT is incremented
   * - any other value
     - uncorrectable. The raw data bits are used, the word's byte offset is written to ECC_ADDR, ECC_STATUS bit 0 is set and the core's uncorrectable-error event is raised

Every bank read counts on its own, so ECC_COUNT can rise by up to four in one cycle (an external read beat with four corrected words). When several words of one external read beat are uncorrectable, ECC_ADDR takes the offset of the word in the lowest-numbered bank. A load or an external read with a corrected error does not write the word back. A merge writes back the corrected and merged word. ECC_COUNT, ECC_ADDR and ECC_STATUS are in the core's register block (:doc:`interface`), and they count and log all reads of the data TCM, from either load-store port, a merge or the external port.

External port
-------------

The external port is the data TCM's crossbar target. A crossbar beat of 16 bytes at byte offset ``o`` (a multiple of 16) covers the four words at row ``o[15:4]``, one in each bank, and is served atomically: all the banks it touches in one cycle.

A write beat must have whole-word strobes, with each group of four strobe bits all ones or all zeros. The words whose strobes are set are written with fresh check bits. A beat with a partial word strobe writes nothing and answers SLVERR. A read beat reads all four words. If any of them is uncorrectable, the beat returns the raw data and answers SLVERR, and the error is logged as above.

Initialisation
--------------

After ``rst_n`` is released every data TCM writes zero data with valid check bits (all zero) to all words, the four banks in parallel, which takes 4,096 cycles. Until it is done, accesses to the data TCM wait: the external port does not accept a request, and boot does not start the cores. So a sub-word store never merges into an uninitialised word.

Defect record
-------------

The top 256 bytes of each data TCM (byte offsets 0xFF00 to 0xFFFF) hold the core's defect record, written by self-test diagnosis (:doc:`repair`). An image load never writes there, because the coordinator refuses a task whose data image would reach 0xFF00. Programs may read the record.

Remote accesses
---------------

A memory operation whose address is not below 0x0001_0000 goes through the core's remote port to the cluster address map. The pipeline holds until the response has arrived. The cycle in which the remote port takes the response is a hold cycle as well, and the bundle moves on in the next cycle. Remote accesses of one bundle are made one at a time in bundle order: loads first in slot order, then stores in slot order. Each is a single crossbar beat. Its address is aligned to the access size (bit 0 cleared for halfwords, bits 1:0 for words), its strobes are set on the accessed bytes for loads as well as stores, and read data is taken from the byte lanes of the address. A remote load that receives an error response (SLVERR or DECERR) returns zero, and a remote store that receives one has written nothing. Both pulse the core's bus-error event and set ECC_STATUS bit 1.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - requests
     - outcome
   * - a load and a store of one bundle to one word
     - the load returns the word as it was before the bundle
   * - two stores of one bundle to one word
     - both take effect in original slot order, the higher slot's bytes win where they overlap
   * - the two load-store ports on one bank in one cycle
     - one hold cycle, loads first, then stores in slot order
   * - the two load-store ports on different banks
     - served in the same cycle
   * - a core port and the external port on one bank
     - the core first, the external beat within 8 cycles as above
   * - any access to a word between a merge's read and its write-back
     - waits for the write-back
   * - two crossbar initiators on one word of a data TCM
     - order free, each beat atomic
   * - a core's local access and a remote access of the same bundle to the same word through the data TCM's cluster-map alias
     - order free
   * - any access and the initialisation after reset
     - the access waits for the end of the initialisation

RAM macros
----------

Every RAM of a core sits behind the single-port RAM wrapper ``pg_ram_sp``, which builds it from flops. The ASAP7 build, which synthesis and layout read, defines ``PG_ASAP7_MACROS``, and the wrapper then maps the two RAM shapes of a core onto the platform's fakeram macros. A RAM of any other shape is built from flops in both builds.

.. list-table::
   :header-rows: 1

   * - RAM
     - words x bits
     - macros
     - macro select
     - macro address
   * - data TCM bank
     - 4096 x 39
     - two ``fakeram7_2048x39``
     - word index bit 11 (byte offset bit 15)
     - word index bits 10:0
   * - program TCM
     - 1024 x (32 x NUM_UNITS)
     - four ``fakeram7_256x256``, write data padded with zeros to 256 bits
     - bundle bits 9:8
     - bundle bits 7:0

Only the selected macro has its chip enable asserted, and every macro gets the same write enable, address and write data. The wrapper registers the macro select in each enabled cycle and takes the read data from that macro. The flop build holds the read data while the RAM is not enabled, but the macros promise no such hold, so a reader must take the read data in the cycle after its read.

Both macros have one port and no write mask. In a cycle with ``ce_in`` high the macro reads the addressed word, and with ``we_in`` high it also writes ``wd_in`` there and returns the word as it was before the write (read-first). The platform's LEF and Liberty views state nothing about the output after a cycle with ``ce_in`` low, and the models make it unknown, so a reader that relied on a hold would fail in the macro build. The simulation models in ``rtl/ram`` have the pins of the platform's LEF and Liberty views, and the macro build of :doc:`verification` (Configurations) runs the wrapper's macro branch on them. When ``ce_in`` is unknown, or ``ce_in`` is high and ``we_in`` or ``addr_in`` is unknown, a model's output becomes unknown, and so does every word that the cycle may have written.

.. list-table::
   :header-rows: 1

   * - pin
     - direction
     - ``fakeram7_2048x39``
     - ``fakeram7_256x256``
   * - ``clk``
     - input
     - 1
     - 1
   * - ``ce_in``
     - input
     - 1
     - 1
   * - ``we_in``
     - input
     - 1
     - 1
   * - ``addr_in``
     - input
     - 11
     - 8
   * - ``wd_in``
     - input
     - 39
     - 256
   * - ``rd_out``
     - output
     - 39
     - 256
