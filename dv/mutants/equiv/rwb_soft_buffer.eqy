# M008: idle_count_q differs from reset until its first clear, and is read only while
# running_q is set. It is proved inside the partition of its reader, together with running_q.
[match rwb_soft_buffer]
gold-nomatch idle_count_q
gate-nomatch idle_count_q

[partition rwb_soft_buffer]
merge running_q,end_timeout
