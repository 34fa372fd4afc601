/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off DECLFILENAME */
// class members read through handles are reported unused by the linter
/* verilator lint_off UNUSEDSIGNAL */
package enm_fe_tb_check_pkg;
  import enm_fe_tb_pkg::*;

  class enm_fe_expected_burst;
    bit [31:0] beats[$];
    int flags;
    longint complete_index = -1;
    // samples a cut burst may deliver before its cut beat
    int cut_min;
    int cut_max;

    function automatic int sequence_number();
      return beats.size() > 0 ? int'(beats[0][15:0]) : -1;
    endfunction
  endclass

  class enm_fe_world;
    enm_fe_expected_burst bursts[$];
    longint counters[NumCounters];
    bit counters_given;
    bit cut_add;
    bit [31:0] irq;
    bit [31:0] irq_mask;
    bit irq_given;
  endclass

  // what one world makes of the observed bursts
  class enm_fe_match;
    bit ok;
    string message;
    int cuts;
    int drops;
    int matched_to[$];
    enm_fe_expected_burst expected_of[$];
  endclass

  class enm_fe_scoreboard;
    enm_fe_world worlds[$];
    string path;

    function automatic bit load(string folder);
      int file;
      string line;
      int number = 0;
      enm_fe_world world;
      path = {folder, "/expected.txt"};
      file = $fopen(path, "r");
      if (file == 0) begin
        tb_error($sformatf("cannot open %s", path));
        return 0;
      end
      while ($fgets(
          line, file
      ) > 0) begin
        string word;
        number++;
        if ($sscanf(line, "%s", word) != 1) continue;
        if (word == "world") begin
          world = new();
          worlds.push_back(world);
        end else if (world == null) begin
          tb_error($sformatf("%s:%0d: '%s' before any world", path, number, word));
          return 0;
        end else if (word == "burst") begin
          enm_fe_expected_burst burst = new();
          int count;
          if ($sscanf(
                  line,
                  "%s %d %d %d %d %d",
                  word,
                  burst.flags,
                  burst.complete_index,
                  count,
                  burst.cut_min,
                  burst.cut_max
              ) != 6) begin
            tb_error($sformatf("%s:%0d: unread burst line", path, number));
            return 0;
          end
          for (int i = 0; i < count; i++) begin
            bit [31:0] beat;
            number++;
            if ($fgets(line, file) <= 0 || $sscanf(line, "%h", beat) != 1) begin
              tb_error($sformatf("%s:%0d: burst ends early", path, number));
              return 0;
            end
            burst.beats.push_back(beat);
          end
          world.bursts.push_back(burst);
        end else if (word == "counters") begin
          int cut_add;
          if ($sscanf(
                  line,
                  "%s %d %d %d %d %d %d",
                  word,
                  world.counters[0],
                  world.counters[1],
                  world.counters[2],
                  world.counters[3],
                  world.counters[4],
                  cut_add
              ) != 7) begin
            tb_error($sformatf("%s:%0d: unread counters line", path, number));
            return 0;
          end
          world.cut_add = cut_add != 0;
          world.counters_given = 1;
        end else if (word == "irq") begin
          if ($sscanf(line, "%s %h %h", word, world.irq, world.irq_mask) != 3) begin
            tb_error($sformatf("%s:%0d: unread irq line", path, number));
            return 0;
          end
          world.irq_given = 1;
        end else if (word != "#") begin
          tb_error($sformatf("%s:%0d: unknown line '%s'", path, number, word));
          return 0;
        end
      end
      $fclose(file);
      if (worlds.size() == 0) begin
        tb_error($sformatf("%s holds no world", path));
        return 0;
      end
      foreach (worlds[w]) begin
        if (!worlds[w].counters_given || !worlds[w].irq_given) begin
          tb_error($sformatf("%s: world %0d lacks its counters or irq line", path, w));
          return 0;
        end
      end
      return 1;
    endfunction

    // the first difference between a seen burst and an expected one, or an empty string
    function automatic string compare(enm_fe_seen_burst seen, enm_fe_expected_burst want,
                                      output bit was_cut);
      int length = seen.data.size();
      int body = length;
      was_cut = 0;
      foreach (seen.user[i]) begin
        if (seen.user[i][UserStart] != (i == 0))
          return $sformatf(
              "start bit %0b on beat %0d at cycle %0d", seen.user[i][UserStart], i, seen.cycle[i]
          );
        if (seen.user[i][UserAbort] && !seen.last[i])
          return $sformatf("abort bit without TLAST on beat %0d at cycle %0d", i, seen.cycle[i]);
      end
      if (seen.ending == EndCut) begin
        if ((want.flags & (FlagCutOk | FlagMustCut)) == 0)
          return $sformatf("burst cut after %0d beats where none may be cut", length - 1);
        body = length - 1;
        if (body < HeaderBeats) return $sformatf("burst cut inside its header, beat %0d", body);
        if (body >= want.beats.size())
          return $sformatf("cut beat after all %0d beats were delivered", body);
        if (body - HeaderBeats < want.cut_min || body - HeaderBeats > want.cut_max)
          return $sformatf(
              "burst cut after %0d samples at cycle %0d, expected %0d to %0d",
              body - HeaderBeats,
              seen.cycle[body],
              want.cut_min,
              want.cut_max
          );
        if (seen.data[body] != body - HeaderBeats)
          return $sformatf(
              "cut beat 0x%08h at cycle %0d, expected the count of samples delivered, 0x%08h",
              seen.data[body],
              seen.cycle[body],
              body - HeaderBeats
          );
        was_cut = 1;
      end else if ((want.flags & FlagMustCut) != 0) begin
        return $sformatf("burst of %0d beats not cut where a cut is due", length);
      end else if (seen.ending == EndReset || seen.ending == EndOpen) begin
        if ((want.flags & FlagResetOk) == 0 || seen.ending == EndOpen)
          return $sformatf("burst ended after %0d beats without TLAST", length);
        if (length > want.beats.size())
          return $sformatf("%0d beats where %0d expected", length, want.beats.size());
      end else if (length != want.beats.size()) begin
        int shorter = length < want.beats.size() ? length : want.beats.size();
        for (int i = 0; i < shorter; i++) begin
          if (seen.data[i] != want.beats[i])
            return $sformatf(
                "beat %0d at cycle %0d is 0x%08h, expected 0x%08h (burst of %0d beats, %0d expected)",
                i,
                seen.cycle[i],
                seen.data[i],
                want.beats[i],
                length,
                want.beats.size()
            );
        end
        return $sformatf("%0d beats where %0d expected", length, want.beats.size());
      end
      for (int i = 0; i < body; i++) begin
        if (seen.data[i] != want.beats[i])
          return $sformatf(
              "beat %0d at cycle %0d is 0x%08h, expected 0x%08h",
              i,
              seen.cycle[i],
              seen.data[i],
              want.beats[i]
          );
      end
      return "";
    endfunction

    function automatic enm_fe_match match(enm_fe_world world, const ref enm_fe_seen_burst seen[$]);
      enm_fe_match result = new();
      int next = 0;
      result.ok = 1;
      foreach (world.bursts[e]) begin
        enm_fe_expected_burst want = world.bursts[e];
        string difference = "no burst seen";
        bit was_cut;
        if (next < seen.size()) begin
          difference = compare(seen[next], want, was_cut);
          if (difference == "") begin
            // cuts and drops before the last reset are not in the counters read at the end
            if (was_cut && (want.flags & FlagResetOk) == 0) result.cuts++;
            result.matched_to.push_back(next);
            result.expected_of.push_back(want);
            next++;
            continue;
          end
        end
        if ((want.flags & FlagDropOk) != 0) begin
          if ((want.flags & FlagResetOk) == 0) result.drops++;
          continue;
        end
        if ((want.flags & FlagResetOk) != 0) continue;
        result.ok = 0;
        result.message = $sformatf(
            "expected burst %0d (sequence %0d, %0d beats): seen burst %0d: %s",
            e,
            want.sequence_number(),
            want.beats.size(),
            next,
            difference
        );
        return result;
      end
      if (next < seen.size()) begin
        result.ok = 0;
        result.message = $sformatf(
            "%0d bursts seen beyond the %0d expected, the first with header 0x%08h at cycle %0d",
            seen.size() - next,
            next,
            seen[next].data[0],
            seen[next].cycle[0]
        );
      end
      return result;
    endfunction
  endclass

endpackage
