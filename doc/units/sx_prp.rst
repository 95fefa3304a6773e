sx_prp
======

``sx_prp`` turns a byte range of a command into host segments with four walker
contexts, so a context waiting for a list line never holds up the others.
``sx_prp_load`` takes each request, reads the command table and computes the
data length. ``sx_prp`` walks the entries and keeps the list prefetch buffer,
a 64 x 64 ``sx_ram_1r1w`` with two lines of eight entries per context.

Pipeline
--------

A request goes to a free context that last served the same slot, and
otherwise to the next free one in turn. The table word then passes T1
(registered), T2 (data length: ``(NLB + 1) << (LBADS + 9)``, ``(NR + 1) x 16``
for dataset management, ``total`` for admin, plus a compare with the word the
context served last) and T3 (list entry count ``(PRP1 offset + length - 1) >>
12``, start position and range check). A word that differs drops the list
position and the lines, and a list read in flight is marked to be discarded.

One walk operation per context is in flight, and a round-robin pick issues
one per cycle:

- S1 maps the page index to PRP1, PRP2, a list entry or the chain slot.
- S2 looks the entry up by list address and valid bit and reads the buffer.
- S3 registers the buffer output.
- S4 checks the entry, pushes the segment and updates the context.

A miss reads from the needed entry to the line end, the list-page end or the
command's last entry, and a hit prefetches the next line of the same page.
Reads use ID ``SX_ID_LIST + context``, size 8 and INCR, so they carry exactly
the entries they name. One read per context is in flight, its line reserved
first. The list page in use is kept across requests, and the walk goes back to
PRP2 only for a request that starts before it.

Errors
------

An entry is checked when a segment needs it. The error segment ends the request.

- PSDT not PRP: ``SX_SERR_SGL``, sc 0x11.
- Range outside the command data, or a list beat with an RRESP error:
  ``SX_SERR_DATA``, sc 0x04.
- Entry or chain pointer with an address bit above 51: ``SX_SERR_SGL``, sc
  0x02 (Invalid Field in Command).
- PRP2, entry or chain pointer with a page offset, or a list pointer that is
  not qword aligned: ``SX_SERR_PRP_OFFSET``, sc 0x13.

Hazards and gaps
----------------

- An entry is valid only after its write, so a lookup never reads a refill.
- Reuse needs the whole table word, slot and admin total to match. A new
  command with identical fields whose host rewrote the list page would be
  walked with stale entries. Invalidating on slot release needs a port from
  ``sx_cpl``.
- SGL walking is not built. Every SGL command gets one error segment.
- ``dv/unit/prp`` reuses a list page only after 190 other pages, so a page
  rewritten right after its command ends is not tested.
