# Abingdon-CTP

Abingdon-CTP is a fixed-latency, time-multiplexed Level-1 cluster trigger
processor for a high-granularity endcap calorimeter. It takes one event every P
bunch crossings (P from 6 to 24) on 16 input lanes of 64 bits, histograms and
smooths its trigger cells in r/z-row order, finds seeds, assigns every cell to
its nearest seed while later rows are still arriving, accumulates up to 128
three-dimensional clusters, computes their properties and sends the most
energetic ones on four 64-bit output lanes exactly L cycles after the event's
last input word. The RTL is Verilog-2005 for ASAP7 at 360 MHz (nine cycles per
40 MHz crossing).

```
             +-----+   +-----+   +-----+   +-----+   +-----+   +-----+   +-----+   +-----+
 16 lanes -->| lnk |-->| unp |-->| hst |-->| sed |-->| clu |-->| acc |-->| prp |-->| out |--> 4 lanes
             +-----+   +-----+   +-----+   +-----+   +--+--+   +-----+   +-----+   +-----+
                ^         |                             ^                             ^
 fast control   |         +-----------------------------+   cells wait for seeds      |
 ----------> +--+--+                                                                  |
             | tfc |---- schedule, tags, epoch, frame start --------------------------+
             +-----+
 APB ------> +-----+
  (pclk)     | rdo |---- register file, configuration port, readout, throttle
             +-----+
```

## Features

The specification is `doc/interface.rst`; design notes are in
`doc/architecture.rst` and the review findings in `doc/design_review.rst`.
Software sees the registers through `include/abd_ctp_regs.h`. What works today
and what does not is listed in `doc/known_issues.rst`.

## Running

The test command, also run by CI (`.ci/run`):

```
make lint test elab
```

`make help` lists the targets. The tools are Verilator, slang, Yosys (with
`read_slang`) and Python 3 with NumPy.
