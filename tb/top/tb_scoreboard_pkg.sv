// tb_scoreboard_pkg: per-source queues of expected result words. Every word seen on res is
// checked at once against the oldest expectation of its source; a word with none fails.
package tb_scoreboard_pkg;
  import tb_common_pkg::*;

  class tb_scoreboard;
    // One queue per source (cmd_rx, walker, lin_chk): words of one source keep their order.
    logic [31:0] cmd_expected[$];
    logic [31:0] walk_expected[$];
    logic [31:0] lin_expected[$];
    int unsigned arrived[NUM_SRC];
    int unsigned checked_words;
    int unsigned dropped_words;

    function new();
      foreach (arrived[src]) arrived[src] = 0;
      checked_words = 0;
      dropped_words = 0;
    endfunction

    function void add(int src, logic [31:0] word);
      case (src)
        SRC_CMD:  cmd_expected.push_back(word);
        SRC_WALK: walk_expected.push_back(word);
        default:  lin_expected.push_back(word);
      endcase
    endfunction

    function int unsigned pending(int src);
      case (src)
        SRC_CMD:  return cmd_expected.size();
        SRC_WALK: return walk_expected.size();
        default:  return lin_expected.size();
      endcase
    endfunction

    function int unsigned outstanding();
      return cmd_expected.size() + walk_expected.size() + lin_expected.size();
    endfunction

    // Checks one word taken on res in cycle `cycle`.
    function void check(logic [31:0] word, longint unsigned cycle);
      int src;
      logic [31:0] expected;
      string name;
      string text;
      src  = word_source(word);
      name = src_name(src);
      text = word_str(word);
      arrived[src]++;
      if (pending(src) == 0)
        $fatal(
            1,
            "[cycle %0d] res: unexpected %s word %08h (%s), no expectation left",
            cycle,
            name,
            word,
            text
        );
      case (src)
        SRC_CMD:  expected = cmd_expected.pop_front();
        SRC_WALK: expected = walk_expected.pop_front();
        default:  expected = lin_expected.pop_front();
      endcase
      if (word !== expected) begin
        string wanted;
        wanted = word_str(expected);
        $fatal(1, "[cycle %0d] res: %s word %0d is %08h (%s), expected %08h (%s)", cycle, name,
               arrived[src], word, text, expected, wanted);
      end
      checked_words++;
      $display("[cycle %0d] res %s #%0d %08h %s", cycle, name, arrived[src], word, text);
    endfunction

    // A reset loses every word in flight: expectations not yet met are dropped.
    function void drop_all();
      dropped_words += outstanding();
      cmd_expected.delete();
      walk_expected.delete();
      lin_expected.delete();
    endfunction

    function string pending_str();
      string text;
      text = $sformatf(
          "c:%0d w:%0d l:%0d outstanding",
          cmd_expected.size(),
          walk_expected.size(),
          lin_expected.size()
      );
      if (cmd_expected.size() > 0) text = {text, $sformatf(", next c %08h", cmd_expected[0])};
      if (walk_expected.size() > 0) text = {text, $sformatf(", next w %08h", walk_expected[0])};
      if (lin_expected.size() > 0) text = {text, $sformatf(", next l %08h", lin_expected[0])};
      return text;
    endfunction
  endclass

endpackage
