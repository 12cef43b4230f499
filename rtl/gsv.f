-F common/common.f
-F fe/fe.f
-F cdc/cdc.f
-F tr/tr.f
-F mimo/mimo.f
-F carrier/carrier.f
-F back/back.f
-F ctrl/ctrl.f
-F top/top.f
