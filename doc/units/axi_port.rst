AXI port
========

Key decisions (draft):

* Address stage of two entries, then a derived stage (errors, piece count,
  channels touched), then a splitter that makes one piece per cycle.
* Read slots are a ring per channel and free in allocation order. A per-slot
  descriptor holds the R beat walk. An order FIFO of channel numbers gives the
  drain order across channels.
* Write slots come from a free mask, because pieces of two channels are taken
  out of order. The audio write buffer is the same 64-row RAM.
* Audio acceptance is checked only while the read splitter is idle, one check
  per cycle, so the count of unseen audio pieces is exact.
* o_audio_pending is raised one cycle before the check for a burst that waits
  only for queue space, so that best-effort takes stop and i_rt_space settles.
