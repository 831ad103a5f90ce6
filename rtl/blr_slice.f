-f rtl/common/common.f
-f rtl/power/power.f
-f rtl/ingress/ingress.f
-f rtl/egress/egress.f
-f rtl/regs/regs.f
-f rtl/tracker/tracker.f
-f rtl/tagpipe/tagpipe.f
-f rtl/partition/partition.f
-f rtl/snoop/snoop.f
-f rtl/data/data.f
-f rtl/dbuf/dbuf.f
-f rtl/memport/memport.f
-f rtl/maint/maint.f
-f rtl/top/top.f
