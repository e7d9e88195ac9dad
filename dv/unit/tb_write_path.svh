// Included inside the read buffer testbenches after their key and piece state.
  int write_phase[NumAb];  // 0 free, 1 buffer, 2 commit
  int write_key[NumAb];
  int write_timer[NumAb];
  int war_owner;
  int war_stable;
  int war_age;

  // Each buffer takes an SB, holds it for a while, and then commits once the readers of the SB are done.
  task automatic write_path_step(input int sb_count);
    int key;
    bit started;
    bit busy_key;
    ab_alloc_valid <= 1'b0;
    started = 1'b0;
    for (int buffer = 0; buffer < NumAb; buffer++) begin
      case (write_phase[buffer])
        0: begin
          if (writes_on && !started && chance(2)) begin
            key = key_index(rnd(NumSurfUsed), rnd(sb_count));
            if (!key_writing[key]) begin
              key_writing[key] = 1'b1;
              started = 1'b1;
              write_phase[buffer] = 1;
              write_key[buffer] = key;
              write_timer[buffer] = 4 + rnd(80);
              ab_busy[buffer] <= 1'b1;
              ab_key[buffer] <= make_key(key);
              ab_alloc_valid <= 1'b1;
              ab_alloc.ab <= AB_IDX_W'(buffer);
              ab_alloc.key <= make_key(key);
              ab_alloc.sb_fmt <= surf_sb_fmt(key / NumSb);
            end
          end
        end
        1: begin
          if (write_timer[buffer] > 0) write_timer[buffer]--;
          else if (war_owner < 0) begin
            war_owner = buffer;
            war_stable = 0;
            war_age = 0;
            write_phase[buffer] = 2;
            key_in_war[write_key[buffer]] = 1'b1;
            ab_busy[buffer] <= 1'b0;
            ce_valid[buffer] <= 1'b1;
            ce_key[buffer] <= ab_key[buffer];
            war_key <= ab_key[buffer];
            war_key_valid <= 1'b1;
          end
        end
        default: begin
          key = write_key[buffer];
          war_age++;
          busy_key = war_busy || key_held(key) ||
              (piece_valid && piece_kind[present] == KindSurf && piece_key[present] == key);
          war_stable = busy_key ? 0 : war_stable + 1;
          if (war_age > 3 && war_stable >= 3) begin
            key_version[key]++;
            key_in_war[key] = 1'b0;
            key_writing[key] = 1'b0;
            write_phase[buffer] = 0;
            war_owner = -1;
            ce_valid[buffer] <= 1'b0;
            war_key_valid <= 1'b0;
          end
        end
      endcase
    end
  endtask
