+incdir+rtl/include
-f rtl/common/common.f
-f rtl/common/fp.f
-f rtl/common/ram.f
-f rtl/common/mport.f
-f rtl/cmd/cmd.f
-f rtl/seq/seq.f
-f rtl/bt/bt.f
-f rtl/kvf/kvf.f
-f rtl/deq/deq.f
-f rtl/rope/rope.f
-f rtl/score/score.f
-f rtl/logit/logit.f
-f rtl/wgt/wgt.f
-f rtl/out/out.f
-f rtl/mrg/mrg.f
rtl/top/hh_top.v
