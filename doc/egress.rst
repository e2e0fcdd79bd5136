Egress
======

``bzd_protocol`` holds the decision table that the lookup reads at S4 and the
three outbound ports of the slice. Each port takes the messages that a decision
commits at S5 into its own decision queue, and it takes tracker follow-ups,
paced BackInvs and ingress Errors from side inputs. A port serves its sources
round-robin, one descriptor at a time, so a descriptor that names several
targets sends all of its flits before another source is served.

Sources
-------

============== ==================================== ================ ==================
Port           Sources, in round-robin order        Decision queue   Flow control
============== ==================================== ================ ==================
snoop out      decisions, paced BackInvs            16 descriptors,  credits, 8 after
                                                    2 pushes a cycle reset
response out   decisions, follow-ups, Errors        8 descriptors    credits, 8 after
                                                                     reset
LLC request    decisions, follow-ups, response-data 8 commands       valid/ready
               Writes
============== ==================================== ================ ==================

Follow-ups pass through a two-entry queue before the port, so the tracker's
selection logic stays off the port's timing path. The queue takes one
follow-up every cycle. Paced BackInvs and Errors come
from registers in their own units and go to the port directly.

A snoop descriptor names its targets as a bitmap in ``targets``. The port sends
one flit per target, lowest core first, one flit per cycle while it holds a
credit. Response, follow-up and Error descriptors must name exactly one target,
and a paced BackInv names its owner alone.

Every flit that leaves on snoop out (Inv, BackInv, FwdGetS or FwdGetM, each
one flit long) is reported to the trackers on ``sent`` in the next cycle, with
the tracker id, generation, target core and mask of its header. A tracker
accepts an answer only after the report of the snoop that it answers, as the
tracker document describes.

The lookup's issue hold reads ``egr.snp_free``, ``egr.rsp_free`` and
``egr.llc_free``. Each is the queue depth less the descriptors held at the
start of the cycle, so a push in this cycle shows in the next. A decision queue
has no ready signal, and a push beyond its depth is a fault of the issue hold.

Flits
-----

The port builds the header from the descriptor and sends only the fields that
the opcode carries, as the Messages table of the interface specification lists
them. ``src`` is ``home_id``, ``dst`` is the target, ``head`` and ``tail`` are
both set, and every other field goes out as zero whatever the descriptor holds.
Each flit of a descriptor with ``dir_inv`` set adds one to the ``dir_inv``
event of the unit.

LLC port
--------

The LLC port sends one command per cycle. Once ``llc_req_valid`` is high, the
grant stays with the same source until the LLC bank takes the command, so the
payload never changes while the bank stalls. For a Write the port drives
``buf_if.rd_id`` with the command's buffer and sends ``buf_if.rd_data`` in
``llc_req_data``. ReadSend fields are zero in other commands, and the data is
zero in every command but a Write.

The cycle after a Write leaves, the port frees its buffer with
``buf_if.free_valid``, and for a Write that came from ``buf_if.wr`` it also
pulses ``buf_if.sent_valid``. A stale PutM's buffer (``egr.drop_valid``) waits
in a queue of eight, one per request buffer, and is freed in a cycle without a
Write free.

The port serves decisions, follow-ups and Writes of response data round robin.
A Flush is offered only while none of them waits and every WriteDone is back,
but once offered it keeps the grant until the bank takes it. While Writes wait,
at most a decision and a follow-up go between two of them, and at most a Flush,
a decision and a follow-up go ahead of the first. Each waiting Write therefore
leaves no later than the third command after the Write before it, and each
command takes no longer than the LLC bank's bound allows (interface
specification, "Ports"). The trackers are always ready for an acknowledgement,
so these Writes are all that an answer waits for at response in. The
interface specification's screening and stall figures follow from them, as
the design review works out under "Slice's share of the screening bound".

``llc_rsp_ready`` is high whenever ``rst_n`` is high. The unit counts the Writes
that still wait for their WriteDone. FlushDone is accepted and has no other
effect here.

Timing
------

================================ =============================================
From                             First transfer on the port
================================ =============================================
decision captured at end of S5   the next cycle, when its queue was empty, the
                                 grant falls to it and a credit is held
tracker follow-up                the cycle after the tracker's transfer, like a
                                 decision
paced BackInv                    the cycle it is offered, when the port is free
================================ =============================================

After reset every port output is low, the queues are empty and the credit
counters hold 8. A descriptor pushed in the first cycle after reset can leave
in the next.

Checker
-------

``bzd_protocol_chk`` is bound to ``bzd_protocol``. It keeps its own credit and
Write counts from the ports and asserts the following.

================================== =============================================
Assertion group                    Property
================================== =============================================
credits                            no flit without a credit, and the count never
                                   exceeds its reset value
framing                            head and tail on every flit, snoop-class
                                   opcodes on snoop out and response-class on
                                   response out, ``src`` is ``home_id``, reserved
                                   bits zero
queues                             no decision push, and no drop, beyond the
                                   free slots
descriptors                        every snoop descriptor has a target, every
                                   response, follow-up and Error has exactly one
handshakes                         follow-ups, Errors, response-data Writes and
                                   LLC commands hold valid and payload until
                                   taken
buffers                            a Write frees its buffer in the next cycle,
                                   ``sent_valid`` follows exactly the Writes from
                                   ``buf_if.wr``
LLC response                       ready outside reset, WriteDone only with a
                                   Write in flight, and the unit's count equals
                                   the checker's
reset                              every port valid is low in reset
================================== =============================================
