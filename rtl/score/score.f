rtl/score/hh_score_qbank.v
rtl/score/hh_score_tree.v
rtl/score/hh_score_csa.v
rtl/score/hh_score_dot.v
rtl/score/hh_score_norm.v
rtl/score/hh_score_post.v
rtl/score/hh_score.v
