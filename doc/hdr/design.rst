HDR block design
================

The HDR block is built from eight units around one pixel pipeline. The host
port holds the registers, the frame queue and the curve banks. Frame control
takes frames from the queue, starts the DMA streams and issues one slot per
cycle into the pipeline. The read DMA fills four stream buffers, and the
pipeline (merge, tone, window, denoise) turns each slot into at most one
output pixel, which the write DMA packs into rows and the statistics unit
counts. The units meet through the interfaces of ``rtl/hdr`` and share the
types of ``sqb_hdr_pkg``.

Host port
---------

Frame control
-------------

DMA
---

Merge
-----

Tone
----

Window
------

Denoise
-------

Statistics
----------
