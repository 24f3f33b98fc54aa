// ============================================================================
// rp_tb_regs_pkg.sv : register header reader for the testbench
// ============================================================================

package rp_tb_regs_pkg;

  // ==========================================================================
  // One #define
  // ==========================================================================
  class rp_define;
    string name;
    string params[$];
    string body;
    bit    function_like;
    bit    is_list;
    longint items[$];
  endclass

  // ==========================================================================
  // Header contents
  // ==========================================================================
  class rp_reg_header;
    rp_define     defs[string];
    string        problems         [$];

    // Expression state
    local string  tokens           [$];
    local int     position;
    local longint bindings[string];
    local bit     failed;
    local int     depth;

    // ------------------------------------------------------------------------
    // Characters
    // ------------------------------------------------------------------------
    local function bit is_space(byte c);
      return c == " " || c == "\t" || c == "\n" || c == "\r";
    endfunction

    local function bit is_word(byte c);
      return c inside {["a" : "z"], ["A" : "Z"], ["0" : "9"], "_"};
    endfunction

    local function string trim(string text);
      int first = 0;
      int last = text.len() - 1;
      while (first <= last && is_space(text.getc(first))) first++;
      while (last >= first && is_space(text.getc(last))) last--;
      if (first > last) return "";
      return text.substr(first, last);
    endfunction

    local function bit starts_with(string text, string prefix);
      if (text.len() < prefix.len()) return 0;
      return text.substr(0, prefix.len() - 1) == prefix;
    endfunction

    function void problem(string msg);
      problems.push_back(msg);
    endfunction

    // ------------------------------------------------------------------------
    // Numbers: decimal or 0x hex, with optional u and l suffixes
    // ------------------------------------------------------------------------
    local function bit parse_number(string text, output longint value);
      string  digits = text;
      longint parsed;
      int     count;
      value = 0;
      while (digits.len() > 0 && (digits.getc(
          digits.len() - 1
      ) inside {"u", "U", "l", "L"}))
      digits = digits.substr(0, digits.len() - 2);
      if (digits.len() == 0) return 0;
      if (digits.len() > 2 && (digits.substr(0, 1) == "0x" || digits.substr(0, 1) == "0X")) begin
        digits = digits.substr(2, digits.len() - 1);
        for (int i = 0; i < digits.len(); i++)
        if (!(digits.getc(i) inside {["0" : "9"], ["a" : "f"], ["A" : "F"]})) return 0;
        count = $sscanf(digits, "%h", parsed);
      end else begin
        for (int i = 0; i < digits.len(); i++) begin
          if (!(digits.getc(i) inside {["0" : "9"]})) return 0;
        end
        count = $sscanf(digits, "%d", parsed);
      end
      if (count != 1) return 0;
      value = parsed;
      return 1;
    endfunction

    // ------------------------------------------------------------------------
    // Tokens
    // ------------------------------------------------------------------------
    local function bit tokenize(string text);
      int i = 0;
      tokens.delete();
      while (i < text.len()) begin
        byte c = text.getc(i);
        if (is_space(c)) begin
          i++;
        end else if (is_word(c)) begin
          int first = i;
          while (i < text.len() && is_word(text.getc(i))) i++;
          tokens.push_back(text.substr(first, i - 1));
        end else if ((c == "<" || c == ">") && i + 1 < text.len() && text.getc(i + 1) == c) begin
          tokens.push_back(text.substr(i, i + 1));
          i += 2;
        end else if (c inside {"(", ")", "+", "-", "*", "/", "~", "|", "&", ",", "{", "}"}) begin
          tokens.push_back(text.substr(i, i));
          i++;
        end else begin
          return 0;
        end
      end
      return 1;
    endfunction

    local function string peek();
      if (position < tokens.size()) return tokens[position];
      return "";
    endfunction

    local function void expect_token(string token);
      if (peek() != token) failed = 1;
      else position++;
    endfunction

    // ------------------------------------------------------------------------
    // Expressions: | & << >> + - * / unary - ~, parentheses
    // ------------------------------------------------------------------------
    local function longint primary();
      string  token = peek();
      longint value;
      if (failed || token == "") begin
        failed = 1;
        return 0;
      end
      position++;
      if (token == "(") begin
        value = or_expr();
        expect_token(")");
        return value;
      end
      if (token == "-") return -primary();
      if (token == "~") return ~primary() & 64'hFFFF_FFFF;
      if (token.getc(0) inside {["0" : "9"]}) begin
        if (!parse_number(token, value)) failed = 1;
        return value;
      end
      if (bindings.exists(token)) return bindings[token];
      if (defs.exists(
              token
          ) && !defs[token].function_like && !defs[token].is_list && depth < 8) begin
        string  saved_tokens              [$] = tokens;
        int     saved_position = position;
        longint saved_bindings            [string] = bindings;
        depth++;
        bindings.delete();
        value = evaluate_text(defs[token].body);
        depth--;
        tokens   = saved_tokens;
        position = saved_position;
        bindings = saved_bindings;
        return value;
      end
      failed = 1;
      return 0;
    endfunction

    local function longint mul_expr();
      longint value = primary();
      while (!failed && (peek() == "*" || peek() == "/")) begin
        string  op = peek();
        longint right;
        position++;
        right = primary();
        if (op == "*") value = value * right;
        else if (right == 0) failed = 1;
        else value = value / right;
      end
      return value;
    endfunction

    local function longint add_expr();
      longint value = mul_expr();
      while (!failed && (peek() == "+" || peek() == "-")) begin
        string op = peek();
        position++;
        if (op == "+") value = value + mul_expr();
        else value = value - mul_expr();
      end
      return value;
    endfunction

    local function longint shift_expr();
      longint value = add_expr();
      while (!failed && (peek() == "<<" || peek() == ">>")) begin
        string  op = peek();
        longint right;
        position++;
        right = add_expr();
        if (right < 0 || right > 63) failed = 1;
        else if (op == "<<") value = value << right;
        else value = value >> right;
      end
      return value;
    endfunction

    local function longint and_expr();
      longint value = shift_expr();
      while (!failed && peek() == "&") begin
        position++;
        value = value & shift_expr();
      end
      return value;
    endfunction

    local function longint or_expr();
      longint value = and_expr();
      while (!failed && peek() == "|") begin
        position++;
        value = value | and_expr();
      end
      return value;
    endfunction

    // Evaluate a whole expression; sets failed on any leftover or bad token
    local function longint evaluate_text(string text);
      longint value;
      if (!tokenize(text)) begin
        failed = 1;
        return 0;
      end
      position = 0;
      value    = or_expr();
      if (position != tokens.size()) failed = 1;
      return value;
    endfunction

    // ------------------------------------------------------------------------
    // Brace lists of numbers
    // ------------------------------------------------------------------------
    local function bit parse_list(string text, ref longint items[$]);
      items.delete();
      if (!tokenize(text)) return 0;
      if (tokens.size() < 2 || tokens[0] != "{" || tokens[tokens.size()-1] != "}") return 0;
      for (int i = 1; i < tokens.size() - 1; i++) begin
        longint value;
        if (i % 2 == 0) begin
          if (tokens[i] != ",") return 0;
        end else begin
          if (!parse_number(tokens[i], value)) return 0;
          items.push_back(value);
        end
      end
      return tokens.size() % 2 == 1 || tokens.size() == 2;
    endfunction

    // ------------------------------------------------------------------------
    // One logical line
    // ------------------------------------------------------------------------
    local function void parse_define(string text, int line_number);
      rp_define define = new();
      int       i = 0;
      int       first;
      longint   value;

      while (i < text.len() && is_word(text.getc(i))) i++;
      if (i == 0) begin
        problem($sformatf("line %0d: #define without a name", line_number));
        return;
      end
      define.name = text.substr(0, i - 1);

      if (i < text.len() && text.getc(i) == "(") begin
        string names;
        int    close = i;
        while (close < text.len() && text.getc(close) != ")") close++;
        if (close >= text.len()) begin
          problem($sformatf("line %0d: unclosed parameter list of %s", line_number, define.name));
          return;
        end
        define.function_like = 1;
        names = (close > i + 1) ? text.substr(i + 1, close - 1) : "";
        first = 0;
        for (int k = 0; k <= names.len(); k++) begin
          if (k == names.len() || names.getc(k) == ",") begin
            define.params.push_back(trim((k > first) ? names.substr(first, k - 1) : ""));
            first = k + 1;
          end
        end
        i = close + 1;
      end
      define.body = (i < text.len()) ? trim(text.substr(i, text.len() - 1)) : "";

      // Every entry must evaluate, so a malformed line is found here
      failed = 0;
      if (define.body.len() == 0) begin
        if (define.function_like)
          problem($sformatf("line %0d: %s has no body", line_number, define.name));
      end else if (define.body.getc(0) == "{") begin
        define.is_list = 1;
        if (!parse_list(define.body, define.items))
          problem($sformatf("line %0d: cannot parse the list %s", line_number, define.name));
      end else begin
        bindings.delete();
        foreach (define.params[k]) bindings[define.params[k]] = 1;
        value = evaluate_text(define.body);
        bindings.delete();
        if (failed)
          problem($sformatf(
                  "line %0d: cannot evaluate %s = %s", line_number, define.name, define.body));
      end
      if (defs.exists(define.name))
        problem($sformatf("line %0d: %s is defined twice", line_number, define.name));
      defs[define.name] = define;
    endfunction

    local function void parse_line(string text, int line_number);
      string rest;
      if (text.len() == 0) return;
      if (text.getc(0) != "#") begin
        problem($sformatf("line %0d: unexpected text '%s'", line_number, text));
        return;
      end
      rest = trim(text.substr(1, text.len() - 1));
      if (starts_with(rest, "define "))
        parse_define(trim(rest.substr(7, rest.len() - 1)), line_number);
      else if (!(starts_with(rest, "ifndef ") || rest == "endif" || starts_with(rest, "endif ")))
        problem($sformatf("line %0d: unexpected directive '%s'", line_number, text));
    endfunction

    // ------------------------------------------------------------------------
    // File
    // ------------------------------------------------------------------------
    function bit load(string path);
      int    file;
      string line;
      string logical = "";
      int    line_number = 0;
      int    logical_start = 0;
      bit    in_comment = 0;

      file = $fopen(path, "r");
      if (file == 0) begin
        problem($sformatf("cannot open %s", path));
        return 0;
      end
      while ($fgets(
          line, file
      ) != 0) begin
        string code = "";
        int    i = 0;
        line_number++;

        // Comments removed, a continued line joined to the next
        while (i < line.len()) begin
          if (in_comment) begin
            if (i + 1 < line.len() && line.substr(i, i + 1) == "*/") begin
              in_comment = 0;
              i += 2;
            end else i++;
          end else if (i + 1 < line.len() && line.substr(i, i + 1) == "/*") begin
            in_comment = 1;
            code = {code, " "};
            i += 2;
          end else if (i + 1 < line.len() && line.substr(i, i + 1) == "//") begin
            i = line.len();
          end else begin
            code = {code, line.substr(i, i)};
            i++;
          end
        end
        code = trim(code);
        if (logical.len() == 0) logical_start = line_number;
        if (code.len() > 0 && code.getc(code.len() - 1) == "\\") begin
          logical = {logical, " ", code.substr(0, code.len() - 2)};
          continue;
        end
        logical = trim({logical, " ", code});
        parse_line(logical, logical_start);
        logical = "";
      end
      $fclose(file);
      if (in_comment) problem("unterminated comment");
      if (logical.len() != 0) problem("continued line at the end of the file");
      if (defs.size() == 0) problem($sformatf("no definitions in %s", path));
      return problems.size() == 0;
    endfunction

    // ------------------------------------------------------------------------
    // Lookups
    // ------------------------------------------------------------------------
    function bit has(string name);
      return defs.exists(name);
    endfunction

    function longint value(string name);
      longint result;
      if (!defs.exists(
              name
          ) || defs[name].function_like || defs[name].is_list || defs[name].body.len() == 0) begin
        problem($sformatf("%s is not a value in the header", name));
        return 0;
      end
      failed = 0;
      bindings.delete();
      result = evaluate_text(defs[name].body);
      if (failed) problem($sformatf("cannot evaluate %s", name));
      return result;
    endfunction

    function longint call(string name, longint args[$]);
      rp_define define;
      longint   result;
      if (!defs.exists(name) || !defs[name].function_like) begin
        problem($sformatf("%s is not a macro with parameters in the header", name));
        return 0;
      end
      define = defs[name];
      if (args.size() != define.params.size()) begin
        problem($sformatf("%s takes %0d arguments", name, define.params.size()));
        return 0;
      end
      failed = 0;
      bindings.delete();
      foreach (args[k]) bindings[define.params[k]] = args[k];
      result = evaluate_text(define.body);
      bindings.delete();
      if (failed) problem($sformatf("cannot evaluate %s", name));
      return result;
    endfunction

    function void list(string name, ref longint items[$]);
      items.delete();
      if (!defs.exists(name) || !defs[name].is_list) begin
        problem($sformatf("%s is not a list in the header", name));
        return;
      end
      items = defs[name].items;
    endfunction

  endclass

endpackage
