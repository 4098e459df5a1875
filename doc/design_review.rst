Design review
=============

The plan was reviewed before design work by reviewers who had no part in it, and again later by a
reader of the plan and the requirements. Each finding below was worked as a concrete case against the
plan and fixed there. The last column names the directed test or run that covers the case in this
repository. A row that says "no test yet" has none.

.. list-table:: Findings
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR1
     - With a report first in every window, an order of window W-1 applied in sub-slot B while the next
       order on the same account had already looked up the history. The later order passed a limit the
       earlier one had used, and its write erased the earlier exposure.
     - high
     - Each event looks up the history in the two cycles before its own sub-slot and bypasses the
       sub-slot just before it.
     - unit tests order_table and exposure (adjacent sub-slots and windows in both orders); table pipeline model (make model, variant pipeline_lookup_at_w3); top tests full_rate and latency_random
   * - DR2
     - A fill in sub-slot A and an order in B on one account: the order's write landed, the fill's was
       dropped, and a later order forwarded the dropped image and lost the order's notional.
     - high
     - The youngest older write in the history or bypass always wins, landed or not. The array is used
       only when there is none.
     - unit tests order_table and exposure (dropped writes); table pipeline model (variants pipeline_forward_unlanded, pipeline_no_drop)
   * - DR3
     - An order rejected for another reason discarded its token refill, so a later order refilled from
       too old a time and was rejected for rate.
     - high
     - Every order writes back its refilled level and arrival time. Only taking the token depends on
       the verdict.
     - unit test exposure (bucket written by rejected orders); top test buckets
   * - DR4
     - A walker visit marked up to four ways, making up to four history entries and audit records in one
       event, which overflowed the history and the audit FIFO.
     - high
     - A visit marks at most one entry, and the walker stays on a set until a visit marks nothing.
     - unit test order_table (one mark per visit); bound checker erd_order_table_chk (one history push per event); top test kill
   * - DR5
     - The walker checked queue room without counting visits in flight, so with egress stalled twelve
       cancel records were lost while their entries were marked.
     - high
     - A visit launches only with a cancel-queue credit, counting visits in flight, and returns it if it
       marks nothing.
     - bound checker erd_rate_kill_chk (credits and cancel queue); top test kill. No test stalls egress during a walk yet
   * - DR6
     - Staging loads and register reads ignored the active bank, so a committed row still waiting to
       drain was reloaded from the array and the next commit restored the old limit.
     - high
     - Reads of configuration tables take the open bank first, then the active bank, then the array.
       Direct writes are refused while a bank drains.
     - top test commit (read-back priority while the active bank drains, direct write and COMMIT refused while draining)
   * - DR7
     - A client cancel arriving after an account kill was accepted.
     - medium
     - Kill rejects every order type. The walker cancels for a killed scope.
     - top test kill (client cancels of a killed account)
   * - DR8
     - An exchange reject of a replace closed an order still working at the exchange, freeing 100
       lots that a later order then used.
     - medium
     - Reports name the request they answer. Acks and rejects of a replace carry the live terms.
       Only a reject of a new order closes the entry.
     - unit test order_table (reject of a replace and of a cancel); top test reports
   * - DR9
     - The audit record with both position and credit figures needed four beats, so a ready sink lost
       half the records at full load.
     - medium
     - The record carries credit used and the worst-case position on the touched side, before and
       after, and fits two beats (bit map in the interface specification).
     - every top test compares every audit record with the reference model
   * - SR1
     - A replace down from 100 to 10 freed 90 lots at once. A new buy of 90 passed, then the exchange
       filled the original 100 and the new order, for a net of 190 against a limit of 100.
     - high
     - An entry keeps live and requested terms and reserves the larger of each until the exchange
       answers. Only one unanswered replace is allowed per order.
     - order protocol model (make model); top test replace_down (a new buy beside a pending replace down is rejected for the long limit)
   * - SR2
     - A fill of the original terms arriving after an accepted replace down to 10 closed the entry, so
       the later replace reject and fills were unknown and the position was 90 short.
     - high
     - Fills apply to the live terms, and an entry with a pending replace stays until the answer.
     - order protocol model (make model); unit test order_table (fill with a replace pending); top test replace_down (fill of the original terms, then the replace reject, then the rest of the fills all match)
   * - SR3
     - A gate cancel rejected by the exchange left cancel requested set, so no later walk cancelled the
       order again while it kept filling on a killed account.
     - high
     - A reject of a cancel clears cancel requested and, while any kill is set, starts another lap.
     - order protocol model (make model, variant protocol_cancel_rule_before); unit test order_table (rewalk); top test kill
   * - SR4
     - The short-sell restriction was a static check, but whether a sell is short depends on the
       position, including earlier orders still in the loop.
     - medium
     - The restriction is checked in the loop as open sell + dQ - net > 0.
     - unit test exposure (short-sell restricted flag); no top test reaches the reason yet
   * - SR5
     - A direct table write just after reset was accepted while the init sequencer was still clearing
       the tables, then erased.
     - medium
     - Every table command and COMMIT is refused with SLVERR until init is done, and STATUS shows init
       done.
     - top test reset_traffic (table command during init answers SLVERR)
