-f rtl/common/common.f
-f rtl/eoc/eoc.f
-f rtl/matrix/matrix.f
-f rtl/periphery/sorter.f
-f rtl/periphery/trigger.f
-f rtl/periphery/framer.f
-f rtl/control/control.f
-f rtl/seu/seu.f
-f rtl/top/top.f
