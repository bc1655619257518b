Ordering
========

The hazard table in ``rga_host`` is the one place where the operations of
a page are put in order. Page order is the order in which operations are
accepted there, and everything below is stated in terms of it. The
host-visible consequences are listed in the Interface chapter, and the
page-lifecycle models check these rules.

Places in page order
--------------------

Host reads take their places at their AR handshakes and host writes when
their frames are reserved, as the Interface chapter defines under Order on
one page. Placing a write at its reservation rather than at its AW/W
handshake keeps a write that waits for a frame from holding up the reads
behind it. Internal page operations (eviction commits, fill completions,
command steps, poison requests and scrub steps) are placed when the table
accepts them.

Rules
-----

#. A write merges into its frame before any read placed after it looks the
   page up, and no write changes the data of a read placed before it. The
   miss path copies the frame's bytes of the line at the read's place, so
   a later write cannot leak into it.
#. A read that misses the page buffer returns the data of the map entry it
   resolved at its place.
#. An operation that changes a page's entry (an eviction commit, a
   zero-range step or a poison request) waits until every earlier read of
   that page has resolved its location and registered as a reader.
#. A slab is released only after every reader that was in flight when the
   entry stopped naming it has finished. Reader epochs track this without
   any search over readers.
#. The map entry changes before the frame becomes clean, and a clean
   frame is dropped only when no request of its page is waiting on it.
#. Fill data never overwrites a byte the host has written, whatever the
   interleaving.
#. Re-dirtying keeps the frame resident, so newer data is never lost.
#. A page has at most one eviction and one fill in flight. Command steps,
   poison requests and scrub rewrites of the page wait until they have
   committed. An eviction withdrawn for want of a slab is no longer in
   flight, so nothing waits behind it. An eviction is placed only once
   every command step and poison request of its page placed before it has
   left stage C, so it reads the frame as that operation left it.
#. A dirty map line stays in the write-back buffer, where lookups and
   MSHRs find it, until the stripe port has accepted its write.
   ``rga_chan`` never issues a read ahead of a queued write to the same
   stripe, and the same holds for free-list stripes.
#. A poison request carries the subchannel and start stripe that failed.
   It changes the entry only if the entry still names that slab, and is
   otherwise only logged. On a raw page it does not set the entry's poison
   bit but starts a fill and an eviction, which store the page raw with
   n = 1 and a line-poison mask.

Where the order is free
-----------------------

Operations on different pages are not ordered against each other, except
through the shared resources named in the rules (frames, map lines,
slabs, stripes). Responses with different IDs, the choice of subchannel
for a slab, the choice of decoder for a job and the order of stripe
commands to different stripes are all free.
