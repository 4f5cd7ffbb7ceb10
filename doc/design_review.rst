Design review
=============

The architecture was reviewed before design work by reviewers who had no part in it and read only the
requirements and the plan. Each finding below was shown with a failing case, the plan was fixed, and the
last column names the test or run that covers it. A finding whose covering test has not landed or does
not pass is marked open.

=====  ==================================================  ========  ==========================================  ===========================
Id     Failing case                                        Severity  Fix                                         Covered by
=====  ==================================================  ========  ==========================================  ===========================
DR-1   CAPTURE 0, CAPTURE 1, ALIGN 0, ... lets channel 1   high      buffer lease until SOLVE, CLEAR, FAULT, a   open
       overwrite channel 0's buffer before its SOLVE,                new capture or LEASE_TIMEOUT; dispatch of
       and a busy slot blocks the queue                              the oldest command with a free slot
DR-2   after a rollback the next round repeats the old     high      one EP per kept version from its first      open
       EP and falsely declares convergence                           capture, rolled-back versions never count
DR-3   a routine VERIFY after a rollback swaps the         high      a rollback empties the shadow, VERIFY       open
       rejected bank back in                                         swaps only after a commit since the last
DR-4   CLEAR or reset leaves old float copies in the       high      identity flags on the solver copies too,    open
       solver, so the replica target is wrong                        honoured by replica load and readback
DR-5   a capture near 4096 samples wraps the capture       high      fixed margin of 136 words, len at most      open
       RAM and fits overwritten data                                 3960, else BAD_COMMAND
DR-6   VERIFY noise rolls back good rounds and two         high      relative VERIFY_MARGIN, rollbacks never     open
       rollbacks meant FAULT                                         cause FAULT
DR-7   SOLVE reuses a VERIFY capture taken with a          high      versions recorded with the capture,         open
       rolled-back bank, and SOLVE then LMS staged two               STALE_CAPTURE; never two stages staged
       candidates fitted against each other
DR-8   convergence compared EP of the identity bank with   medium    as DR-2; the one-round bring-up completes   open
       EP after the first round                                      LMS with NOT_CONVERGED
DR-9   binary32 normal equations in plain powers miss the  high      orthogonal basis, equilibration, lambda on  open
       1e-3 lstsq requirement                                        the unit diagonal
DR-10  three float copies per stage waste a third of the   medium    two copies mirroring the banks with a       open
       coefficient store                                             shadow state
R2-1   after PA drift VERIFY compares a fresh EP with an   high      each candidate carries the EP of its own    open
       old one and rejects a better commit                           capture as its baseline
R2-2   COMMIT times out while its tag is in flight, then   high      no timeout once the tag has entered, the    open
       the swap happens and SOLVE writes the live bank               commit completes when every stage flipped
R2-3   a true delay far outside the window gives a chance  high      mean-removed normalised correlation and a   open
       peak inside it and ALIGN returns OK                           minimum peak (ALIGN_MIN_PEAK)
R2-4   a SOLVE between COMMIT and VERIFY overwrites the    high      SOLVE and LMS test the unverified commit    open
       bank that VERIFY must return to                               first and roll back instead of staging
R2-5   FAULT ends the lease while the channel's SOLVE      high      abort the job, end the lease only after     open
       still replays the buffer                                      every engine has stopped
=====  ==================================================  ========  ==========================================  ===========================
