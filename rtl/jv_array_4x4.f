-f rtl/common/common.f
-f rtl/router/router.f
-f rtl/smem/smem.f
-f rtl/vlsu/vlsu.f
-f rtl/ni/ni.f
-f rtl/core/core.f
-f rtl/sysport/sysport.f
-f rtl/partctrl/partctrl.f
-f rtl/sync/sync.f
-f rtl/vlane/vlane.f
-f rtl/vseq/vseq.f
-f rtl/top/top.f
