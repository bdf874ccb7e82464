// ============================================================================
// efe_binds.sv : bound checkers of every front-end unit
// ============================================================================

bind efe_top efe_top_checker u_top_checker (.*);
bind efe_ftq efe_ftq_checker u_ftq_checker (.*);
bind efe_uop_cache efe_uop_cache_checker u_uop_cache_checker (.*);
bind efe_uop_queue efe_uop_queue_checker u_uop_queue_checker (.*);
bind efe_predict efe_predict_checker u_predict_checker (.*);
bind efe_btb efe_btb_checker u_btb_checker (.*);
bind efe_direction efe_direction_checker u_direction_checker (.*);
bind efe_target efe_target_checker u_target_checker (.*);
bind efe_fetch efe_fetch_checker u_fetch_checker (.*);
bind efe_decode efe_decode_checker u_decode_checker (.*);
bind efe_train efe_train_checker u_train_checker (.*);
