// Event table checker on every table
bind gld_event_table gld_event_table_props #(
    .NumEntries(NumEntries)
) u_event_table_props (
    .clk             (clk),
    .rst_n           (rst_n),
    .allocate        (allocate),
    .cfg_epoch       (cfg_epoch),
    .trigger         (trigger),
    .release_fire    (release_fire),
    .release_event   (release_event),
    .tail_q          (tail_q),
    .open_q          (open_q),
    .open_next       (open_next),
    .state_q         (state_q),
    .done_valid      (done_valid),
    .done            (done),
    .apply_valid     (apply_valid),
    .apply_req       (apply_req),
    .commit_request  (commit_request),
    .commit_pending_q(commit_pending_q),
    .new_timeout     (new_timeout),
    .now_q           (now_q),
    .deadline_q      (deadline_q),
    .store_at        (store_at),
    .store_deadline  (store_q.deadline),
    .expired_q       (expired_q)
);
